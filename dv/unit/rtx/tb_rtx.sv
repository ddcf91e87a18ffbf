// Ring manager unit testbench

`timescale 1ns / 1ps

module tb_rtx;
  import mz_pkg::*;

  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned Segments = 120;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.8695 clk = ~clk;

  mz_axi_if #(
      .AddrW(DdrAddrW),
      .DataW(DdrDataW),
      .IdW  (DdrIdW)
  ) ddr ();
  mz_ring_wr_if ring_wr ();
  mz_resend_if resend ();
  mz_rtx_req_if rtx_req ();
  mz_ring_stat_if ring_stat ();
  mz_install_if install ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_stat_if stat ();
  mz_cfg_if cfg ();
  logic init_done;

  mz_rtx u_dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ddr(ddr),
      .ring_wr(ring_wr),
      .resend(resend),
      .rtx_req(rtx_req),
      .ring_stat(ring_stat),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd)
  );

  // ---------------------------------------------------------------------------
  // Reference ring contents and DDR model
  // ---------------------------------------------------------------------------

  byte unsigned sent_bytes[int][longint];
  byte unsigned ddr_mem[longint];
  int pending_write[longint];
  // Byte addresses of the segment being resent; a line read may also cover
  // neighbouring bytes whose writes are still in flight, which are not used
  bit resend_addrs[longint];
  logic [DdrAddrW-1:0] ring_base[Sessions];
  int ring_size[Sessions];
  int errors = 0;
  bit inject_read_error = 0;

  typedef struct {
    logic [DdrAddrW-1:0] addr;
    int beats;
  } burst_t;

  burst_t aw_q[$];
  burst_t ar_q[$];
  int b_delay_q[$];
  longint b_addr_q[$][$];
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Write address and data
  burst_t w_cur;
  int w_beat = 0;
  longint w_bytes[$];

  initial begin
    ddr.awready = 1'b0;
    ddr.wready = 1'b0;
    ddr.bvalid = 1'b0;
    ddr.bresp = 2'b00;
    ddr.bid = '0;
    ddr.arready = 1'b0;
    ddr.rvalid = 1'b0;
    ddr.rlast = 1'b0;
    ddr.rresp = 2'b00;
    ddr.rid = '0;
    ddr.rdata = '0;
  end

  always @(posedge clk) begin
    if (rst) begin
      ddr.awready <= 1'b0;
      ddr.wready  <= 1'b0;
    end else begin
      ddr.awready <= ($urandom_range(0, 3) != 0);
      ddr.wready  <= ($urandom_range(0, 4) != 0) && (aw_q.size() != 0);
      if (ddr.awvalid && ddr.awready) begin
        burst_t b;
        b.addr  = ddr.awaddr;
        b.beats = int'(ddr.awlen) + 1;
        aw_q.push_back(b);
      end
      if (ddr.wvalid && ddr.wready) begin
        if (w_beat == 0) begin
          w_cur = aw_q[0];
        end
        for (int i = 0; i < 16; i++) begin
          if (ddr.wstrb[i]) begin
            longint a;
            a = longint'(w_cur.addr) + 16 * w_beat + i;
            ddr_mem[a] = ddr.wdata[8*i+:8];
            pending_write[a] = pending_write.exists(a) ? pending_write[a] + 1 : 1;
            w_bytes.push_back(a);
          end
        end
        if (ddr.wlast != (w_beat == w_cur.beats - 1)) begin
          $error("tb_rtx: wlast at beat %0d of %0d", w_beat, w_cur.beats);
          errors++;
        end
        w_beat = ddr.wlast ? 0 : w_beat + 1;
        if (ddr.wlast) begin
          void'(aw_q.pop_front());
          b_delay_q.push_back(cycle + $urandom_range(5, 40));
          b_addr_q.push_back(w_bytes);
          w_bytes.delete();
        end
      end
    end
  end

  // Write responses in order after a delay, none while held
  bit hold_b = 1'b0;
  always @(posedge clk) begin
    if (rst) begin
      ddr.bvalid <= 1'b0;
    end else begin
      if (ddr.bvalid && ddr.bready) begin
        ddr.bvalid <= 1'b0;
        for (int k = 0; k < b_addr_q[0].size(); k++) begin
          pending_write[b_addr_q[0][k]]--;
        end
        void'(b_addr_q.pop_front());
        void'(b_delay_q.pop_front());
      end else if (!ddr.bvalid && !hold_b && b_delay_q.size() != 0 && cycle >= b_delay_q[0]) begin
        ddr.bvalid <= 1'b1;
      end
    end
  end

  // Reads: latency 100 to 160 cycles, in order
  typedef struct {
    burst_t b;
    int due;
  } rd_t;
  rd_t rd_q[$];
  int r_beat = 0;
  int reads_issued = 0;

  always @(posedge clk) begin
    if (rst) begin
      ddr.arready <= 1'b0;
      ddr.rvalid  <= 1'b0;
    end else begin
      ddr.arready <= ($urandom_range(0, 3) != 0);
      if (ddr.arvalid && ddr.arready) begin
        rd_t r;
        reads_issued++;
        r.b.addr = ddr.araddr;
        r.b.beats = int'(ddr.arlen) + 1;
        r.due = cycle + $urandom_range(100, 160);
        // No byte of a read may still wait for its write response
        for (int i = 0; i < 16 * r.b.beats; i++) begin
          longint a;
          a = longint'(r.b.addr) + i;
          if (resend_addrs.exists(a) && pending_write.exists(a) && pending_write[a] != 0) begin
            $error("tb_rtx: read of 0x%0h before its write response", a);
            errors++;
            break;
          end
        end
        rd_q.push_back(r);
      end
      if (ddr.rvalid && ddr.rready) begin
        ddr.rvalid <= 1'b0;
        if (ddr.rlast) begin
          void'(rd_q.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!(ddr.rvalid && !ddr.rready) && rd_q.size() != 0 && cycle >= rd_q[0].due &&
          $urandom_range(
              0, 5
          ) != 0) begin
        logic [127:0] d;
        for (int i = 0; i < 16; i++) begin
          longint a;
          a = longint'(rd_q[0].b.addr) + 16 * r_beat + i;
          d[8*i+:8] = ddr_mem.exists(a) ? ddr_mem[a] : 8'hxx;
        end
        ddr.rdata  <= d;
        ddr.rlast  <= (r_beat == rd_q[0].b.beats - 1);
        ddr.rvalid <= 1'b1;
        ddr.rresp  <= inject_read_error ? 2'b10 : 2'b00;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  seq_t snd_nxt[Sessions];
  seq_t snd_una[Sessions];
  seq_t seg_seq[Sessions][$];
  int seg_len[Sessions][$];
  int resends_done = 0;
  int bytes_checked = 0;

  // Ring edges as the session table keeps them, and the first byte of a
  // resend read in progress per session
  seq_t ring_edge[Sessions];
  int edges_seen = 0;
  bit read_out[Sessions];
  seq_t read_start[Sessions];

  // Check every new edge: never past one ring size from the oldest segment
  // that is not wholly acknowledged, nor from a segment whose DDR read is out
  always @(posedge clk) begin
    if (!rst && ring_stat.edge_valid) begin
      int   sid;
      seq_t floor;
      sid   = int'(ring_stat.edge_sid);
      floor = (seg_seq[sid].size() != 0) ? seg_seq[sid][0] : snd_una[sid];
      if ($signed(ring_stat.edge_seq - (floor + seq_t'(ring_size[sid]))) > 0) begin
        $error("tb_rtx: session %0d ring edge 0x%0h past 0x%0h plus the ring", sid,
               ring_stat.edge_seq, floor);
        errors++;
      end
      if (read_out[sid] && rd_q.size() != 0 && $signed(
              ring_stat.edge_seq - (read_start[sid] + seq_t'(ring_size[sid]))
          ) > 0) begin
        $error("tb_rtx: session %0d ring edge 0x%0h moved past the resend at 0x%0h", sid,
               ring_stat.edge_seq, read_start[sid]);
        errors++;
      end
      ring_edge[sid] <= ring_stat.edge_seq;
      edges_seen++;
    end
  end

  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic do_install(int sid, int log2, logic [DdrAddrW-1:0] base, seq_t isn);
    cmd_install_w2_t w2;
    cmd_install_w7_t w7;
    w2 = '0;
    w7 = '0;
    w2.snd_nxt = isn;
    w7.ring_base = base;
    w7.ring_log2 = 8'(log2);
    install.words = '0;
    install.words[2] = w2;
    install.words[7] = w7;
    install.sid = sid_t'(sid);
    install.gen = '0;
    install.active = 1'b1;
    install.valid = 1'b1;
    ring_base[sid] = base;
    ring_size[sid] = 1 << log2;
    ring_edge[sid] = isn + seq_t'(1 << log2);
    snd_nxt[sid] = isn;
    snd_una[sid] = isn;
    tick();
    install.valid = 1'b0;
  endtask

  // Send one segment's payload copy and commit it
  task automatic send_segment(int sid, int len);
    byte unsigned pay[];
    int beats;
    int sum;
    pay = new[len];
    sum = 0;
    foreach (pay[i]) begin
      pay[i] = 8'($urandom);
      sent_bytes[sid][longint'(snd_nxt[sid]+seq_t'(i))] = pay[i];
      sum += (i % 2 == 0) ? int'(pay[i]) << 8 : int'(pay[i]);
    end
    while (sum > 16'hffff) sum = (sum & 16'hffff) + (sum >> 16);
    while (ring_wr.room_fire == 1'b0 || ring_wr.room_bulk < 16'(len)) tick();
    beats = (len + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      ring_wr.valid = 1'b1;
      ring_wr.first = (b == 0);
      ring_wr.last  = (b == beats - 1);
      ring_wr.sid   = sid_t'(sid);
      ring_wr.seq   = snd_nxt[sid];
      ring_wr.len   = 16'(len);
      ring_wr.keep  = '0;
      ring_wr.data  = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < len) begin
          ring_wr.keep[i] = 1'b1;
          ring_wr.data[8*i+:8] = pay[8*b+i];
        end
      end
      tick();
    end
    ring_wr.valid = 1'b0;
    txcommit.valid = 1'b1;
    txcommit.sid = sid_t'(sid);
    txcommit.kind = JOB_HOST_SEG;
    txcommit.seq = snd_nxt[sid];
    txcommit.pay_len = 16'(len);
    txcommit.pay_sum = 16'(sum);
    tick();
    txcommit.valid = 1'b0;
    seg_seq[sid].push_back(snd_nxt[sid]);
    seg_len[sid].push_back(len);
    snd_nxt[sid] += seq_t'(len);
  endtask

  task automatic ack_to(int sid, seq_t una);
    ackupd.valid = 1'b1;
    ackupd.una_valid = 1'b1;
    ackupd.sid = sid_t'(sid);
    ackupd.snd_una = una;
    snd_una[sid] = una;
    while (seg_seq[sid].size() != 0 &&
           int'(una - (seg_seq[sid][0] + seq_t'(seg_len[sid][0]))) >= 0) begin
      void'(seg_seq[sid].pop_front());
      void'(seg_len[sid].pop_front());
    end
    tick();
    ackupd.valid = 1'b0;
    ackupd.una_valid = 1'b0;
  endtask

  // Ask for a resend of the oldest segment
  task automatic request_resend(int sid);
    bit taken;
    rtx_req.valid = 1'b1;
    rtx_req.sid   = sid_t'(sid);
    rtx_req.seq   = snd_una[sid];
    rtx_req.kind  = RTX_FAST;
    // Sample ready before the edge that takes the request
    do begin
      #0.1;
      taken = rtx_req.ready;
      tick();
    end while (!taken);
    rtx_req.valid = 1'b0;
  endtask

  // Ask for a resend of the oldest segment and read it back like the frame builder
  task automatic resend_head(int sid);
    int   slot;
    seq_t seq;
    int   len;
    int   got;
    int   beats_out;
    resend_addrs.delete();
    for (int i = 0; i < seg_len[sid][0]; i++) begin
      longint off;
      off = longint'((seg_seq[sid][0] + seq_t'(i)) & seq_t'(ring_size[sid] - 1));
      resend_addrs[longint'(ring_base[sid])+off] = 1'b1;
    end
    read_start[sid] = seg_seq[sid][0];
    read_out[sid]   = 1'b1;
    request_resend(sid);
    resend.rdy_ready = 1'b1;
    do tick(); while (!resend.rdy_valid);
    slot = int'(resend.rdy_slot);
    seq  = resend.rdy_seq;
    len  = int'(resend.rdy_len);
    if (int'(resend.rdy_sid) != sid) begin
      $error("tb_rtx: resend for session %0d, asked %0d", resend.rdy_sid, sid);
      errors++;
    end
    tick();
    resend.rdy_ready = 1'b0;
    resend.rd_start  = 1'b1;
    resend.rd_slot   = 4'(slot);
    tick();
    resend.rd_start = 1'b0;
    repeat (8) tick();
    got = 0;
    beats_out = 0;
    while (got < len) begin
      resend.data_ready = ($urandom_range(0, 3) != 0);
      #0.1;
      if (resend.data_ready && resend.data_valid) begin
        if (resend.dry) begin
          $error("tb_rtx: resend ran dry at byte %0d", got);
          errors++;
          break;
        end
        for (int i = 0; i < 8; i++) begin
          if (resend.keep[i]) begin
            byte unsigned exp;
            exp = sent_bytes[sid][longint'(seq+seq_t'(got))];
            if (resend.data[8*i+:8] !== exp) begin
              $error("tb_rtx: session %0d seq 0x%0h byte %0d: expected %02h, seen %02h", sid, seq,
                     got, exp, resend.data[8*i+:8]);
              errors++;
            end
            got++;
            bytes_checked++;
          end
        end
        if (resend.last != (got >= len)) begin
          $error("tb_rtx: last flag wrong at byte %0d of %0d", got, len);
          errors++;
        end
        beats_out++;
      end
      tick();
    end
    resend.data_ready = 1'b0;
    resend.rd_done = 1'b1;
    tick();
    resend.rd_done = 1'b0;
    read_out[sid]  = 1'b0;
    resends_done++;
  endtask

  // Send only what the ring edge allows, as the session table does
  task automatic send_to_edge(int sid, int len);
    for (int i = 0; i < 400 && $signed(snd_nxt[sid] + seq_t'(len) - ring_edge[sid]) > 0; i++)
      tick();
    if ($signed(snd_nxt[sid] + seq_t'(len) - ring_edge[sid]) > 0) begin
      $error("tb_rtx: session %0d: no ring room for %0d bytes at 0x%0h, edge 0x%0h", sid, len,
             snd_nxt[sid], ring_edge[sid]);
      errors++;
    end else begin
      send_segment(sid, len);
    end
  endtask

  // Stop the session while its resend read is out, then take the offer and drop it
  // a cycle later as the scheduler does
  task automatic drop_stopped(int sid);
    bit taken;
    int slot;
    int reads_before;
    reads_before = reads_issued;
    request_resend(sid);
    while (reads_issued == reads_before) tick();
    install.stop[sid] = 1'b1;
    resend.rdy_ready  = 1'b1;
    do begin
      #0.1;
      taken = resend.rdy_valid;
      slot  = int'(resend.rdy_slot);
      tick();
    end while (!taken);
    resend.rdy_ready = 1'b0;
    tick();
    resend.drop_valid = 1'b1;
    resend.drop_slot  = 4'(slot);
    tick();
    resend.drop_valid = 1'b0;
    while (rd_q.size() != 0) tick();
    repeat (5) tick();
    install.stop[sid] = 1'b0;
  endtask

  // A resend after a partial ACK, with the ring filled up to its edge before
  // and while the read is out
  task automatic partial_ack_resend(int sid);
    seq_t first;
    seq_t edge_before;
    $display("tb_rtx: resend of a partly acknowledged segment with the ring full to its edge");
    ack_to(sid, snd_nxt[sid]);
    repeat (20) tick();
    first = snd_nxt[sid];
    repeat (3) send_to_edge(sid, 1000);
    ack_to(sid, first + 500);
    repeat (20) tick();
    if (ring_edge[sid] != first + seq_t'(ring_size[sid])) begin
      $error("tb_rtx: edge 0x%0h after a partial ACK, expected 0x%0h", ring_edge[sid],
             first + seq_t'(ring_size[sid]));
      errors++;
    end
    // Fill the ring exactly to the edge, so an edge past the segment start would
    // overwrite its acknowledged bytes
    while (snd_nxt[sid] != ring_edge[sid]) begin
      send_to_edge(sid,
                   (int'(ring_edge[sid] - snd_nxt[sid]) > 1448) ? 1448 :
                   int'(ring_edge[sid] - snd_nxt[sid]));
    end
    repeat (100) tick();
    resend_head(sid);

    // Acknowledge the segment while its read is out: the edge waits for the read
    read_start[sid] = seg_seq[sid][0];
    read_out[sid] = 1'b1;
    edge_before = ring_edge[sid];
    begin
      int reads_before;
      reads_before = reads_issued;
      request_resend(sid);
      while (reads_issued == reads_before) tick();
    end
    ack_to(sid, first + 1000);
    while (rd_q.size() != 0) begin
      if (ring_edge[sid] != edge_before) begin
        $error("tb_rtx: edge moved from 0x%0h to 0x%0h during a resend read", edge_before,
               ring_edge[sid]);
        errors++;
        break;
      end
      tick();
    end
    begin
      bit taken;
      int slot;
      resend.rdy_ready = 1'b1;
      do begin
        #0.1;
        taken = resend.rdy_valid;
        slot  = int'(resend.rdy_slot);
        tick();
      end while (!taken);
      resend.rdy_ready = 1'b0;
      resend.rd_start  = 1'b1;
      resend.rd_slot   = 4'(slot);
    end
    tick();
    resend.rd_start   = 1'b0;
    resend.data_ready = 1'b1;
    while (!(resend.data_valid && resend.last)) tick();
    tick();
    resend.data_ready = 1'b0;
    resend.rd_done = 1'b1;
    tick();
    resend.rd_done = 1'b0;
    read_out[sid]  = 1'b0;
    repeat (20) tick();
    // With segments still in flight the tail stays one largest segment behind
    // the ACK, and never before the segment start it held
    begin
      seq_t less;
      seq_t tail_expected;
      less = first + 1000 - seq_t'((MaxMss > MaxFirePayload) ? MaxMss : MaxFirePayload);
      tail_expected = ($signed(less - first) > 0) ? less : first;
      if (ring_edge[sid] != tail_expected + seq_t'(ring_size[sid])) begin
        $error("tb_rtx: edge 0x%0h after the read, expected 0x%0h", ring_edge[sid],
               tail_expected + seq_t'(ring_size[sid]));
        errors++;
      end
    end
    // Free room past the reserve before the next segment
    ack_to(sid, first + 3000);
    repeat (20) tick();
    send_to_edge(sid, 1000);
    ack_to(sid, snd_nxt[sid]);
    repeat (20) tick();
  endtask

  initial begin
    install.valid = 1'b0;
    install.stop = '0;
    ring_wr.valid = 1'b0;
    txcommit.valid = 1'b0;
    ackupd.valid = 1'b0;
    ackupd.una_valid = 1'b0;
    rtx_req.valid = 1'b0;
    resend.rdy_ready = 1'b0;
    resend.rd_start = 1'b0;
    resend.rd_slot = '0;
    resend.data_ready = 1'b0;
    resend.rd_done = 1'b0;
    resend.drop_valid = 1'b0;
    resend.drop_slot = '0;
    repeat (5) tick();
    rst = 1'b0;
    while (!init_done) tick();

    $display("tb_rtx: installing sessions with 4 KiB and 64 KiB rings");
    do_install(0, 12, 40'h00_1000_0000, 32'hffff_f000);
    do_install(1, 16, 40'h00_2000_0000, 32'h1a2b_0000);

    $display("tb_rtx: sending %0d segments across the ring ends and 4 KiB pages", Segments);
    for (int n = 0; n < Segments; n++) begin
      int sid;
      int len;
      sid = n % 2;
      len = (n % 7 == 0) ? 1448 : $urandom_range(1, 600);
      // Keep a 4 KiB ring from overrunning its unacknowledged bytes
      if (int'(snd_nxt[sid] - snd_una[sid]) + len > ring_size[sid]) begin
        ack_to(sid, snd_nxt[sid]);
      end
      send_segment(sid, len);
      if (n % 5 == 4) begin
        // Acknowledge up to the oldest segment still held, then resend it
        ack_to(sid, seg_seq[sid][0]);
        $display("tb_rtx: resend of session %0d at 0x%0h", sid, snd_una[sid]);
        resend_head(sid);
        ack_to(sid, snd_nxt[sid] - seq_t'(len));
      end
    end

    $display("tb_rtx: resending every descriptor left on session 1");
    while (seg_seq[1].size() != 0) begin
      seq_t head_end;
      if (seg_seq[1][0] != snd_una[1]) begin
        ack_to(1, seg_seq[1][0]);
      end
      resend_head(1);
      head_end = seg_seq[1][0] + seq_t'(seg_len[1][0]);
      ack_to(1, head_end);
      repeat (3) tick();
    end

    // An ACK that covers the segment while its read waits for the write response
    $display("tb_rtx: resend of a segment acknowledged before its read is issued");
    ack_to(0, snd_nxt[0]);
    repeat (200) tick();
    begin
      int reads_before;
      hold_b = 1'b1;
      send_segment(0, 300);
      reads_before = reads_issued;
      request_resend(0);
      repeat (50) tick();
      ack_to(0, snd_nxt[0]);
      hold_b = 1'b0;
      for (int i = 0; i < 600; i++) begin
        if (resend.rdy_valid) begin
          $error("tb_rtx: an acknowledged segment was offered for resend");
          errors++;
          break;
        end
        tick();
      end
      if (reads_issued != reads_before) begin
        $error("tb_rtx: %0d reads issued for an acknowledged segment", reads_issued - reads_before);
        errors++;
      end
    end

    repeat (200) tick();
    do_install(2, 13, 40'h00_3000_0000, 32'hffff_f800);
    partial_ack_resend(0);
    partial_ack_resend(2);

    // Free both slots by drops, then resend on another session
    repeat (200) tick();
    $display("tb_rtx: two resends dropped for a stopped session, then a resend of another");
    send_to_edge(2, 700);
    repeat (100) tick();
    drop_stopped(2);
    drop_stopped(2);
    ack_to(2, snd_nxt[2]);
    send_to_edge(0, 400);
    repeat (100) tick();
    resend_head(0);
    ack_to(0, snd_nxt[0]);

    repeat (200) tick();
    $display("tb_rtx: %0d ring edges checked", edges_seen);
    if (errors == 0 && resends_done > 10) begin
      $display("tb_rtx: %0d resends, %0d bytes checked", resends_done, bytes_checked);
      $display("TEST PASSED");
    end else begin
      $display("tb_rtx: %0d errors, %0d resends", errors, resends_done);
      $display("TEST FAILED");
      $error("tb_rtx failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("tb_rtx: watchdog expired after %0d cycles", Watchdog);
    $display("TEST FAILED");
    $finish;
  end
endmodule
