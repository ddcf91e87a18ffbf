// Session unit directed testbench

module tb_sess;
  import mz_pkg::*;

  logic clk;
  logic rst;
  logic init_done;
  ptp_t ptp_time;
  int   cycle;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_cmd_if cmd ();
  mz_done_if done ();
  mz_evt_if evt ();
  mz_hit_if hit ();
  mz_install_if install ();
  mz_gen_if gen ();
  mz_fire_rpt_if fire_rpt ();
  mz_job_if job ();
  mz_prep_if prep ();
  mz_frame_done_if frame_done ();
  mz_ctr_if ctr ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_tmr_req_if tmr_req ();
  mz_resend_if resend ();
  mz_ring_stat_if ring_stat ();
  mz_aes_key_if aes_key ();
  mz_rec_if rec ();
  mz_gh_rdy_if gh_rdy ();

  // Every precompute slot reads as ready, and a key request completes a few cycles
  // after it is taken
  assign aes_key.ready = 1'b1;
  assign aes_key.h = '0;
  assign rec.read_done = 1'b0;
  assign rec.read_done_sid = '0;
  assign gh_rdy.ready = 1'b1;
  assign gh_rdy.ready_all = '1;

  mz_sess dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_time),
      .cmd(cmd),
      .done(done),
      .evt(evt),
      .hit(hit),
      .install(install),
      .gen(gen),
      .fire_rpt(fire_rpt),
      .job(job),
      .prep(prep),
      .frame_done(frame_done),
      .ctr(ctr),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .tmr_req(tmr_req),
      .resend(resend),
      .ring_stat(ring_stat),
      .key(aes_key),
      .rec(rec),
      .gh_rdy(gh_rdy)
  );

  // Fixed inputs
  assign cfg.timer_tick = 16'd575;
  assign cfg.fire_wait_limit = 16'd2000;
  assign cfg.handback_drain_limit = 32'd100000;
  assign cfg.ts_shift = 32'd10;
  assign gen.install_block = '0;
  assign ring_stat.desc_avail = '1;
  assign ring_stat.desc_after_one = '1;
  assign ring_stat.desc_after_two = '1;
  assign ring_stat.edge_valid = 1'b0;
  assign ring_stat.edge_sid = '0;
  assign ring_stat.edge_seq = '0;
  assign ring_stat.rd_busy = '0;

  // Answer every committed ring write in the next cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      ring_stat.resp_valid <= 1'b0;
    end else begin
      ring_stat.resp_valid <= txcommit.valid && txcommit.pay_len != 16'd0 &&
          (txcommit.kind == JOB_FIRE || txcommit.kind == JOB_HOST_SEG);
    end
    ring_stat.resp_sid <= txcommit.sid;
    ring_stat.resp_low <= 16'(txcommit.seq + seq_t'(txcommit.pay_len));
  end
  assign done.ready = 1'b1;
  assign evt.ready = 1'b1;
  assign tmr_req.cwnd_valid = 1'b0;
  assign tmr_req.cwnd_sid = '0;
  assign tmr_req.cwnd = '0;
  assign resend.rdy_valid = 1'b0;
  assign resend.rdy_sid = '0;
  assign resend.rdy_seq = '0;
  assign resend.rdy_len = '0;
  assign resend.rdy_sum = '0;
  assign resend.rdy_slot = '0;
  assign ackupd.ts_recent = '0;
  assign ackupd.dup_ack = 1'b0;
  assign ackupd.rtt_valid = 1'b0;
  assign ackupd.rtt_sample = '0;
  assign ackupd.data_in_order = 1'b0;
  assign ackupd.out_of_order = 1'b0;
  assign ackupd.rst = 1'b0;
  assign ackupd.fin = 1'b0;

  initial cycle = 0;

  // Complete each key request three cycles after it is taken
  initial begin
    aes_key.done = 1'b0;
    aes_key.done_sid = '0;
    forever begin
      @(posedge clk);
      if (aes_key.valid && aes_key.ready) begin
        sid_t key_sid;
        key_sid = aes_key.sid;
        repeat (3) @(posedge clk);
        aes_key.done <= 1'b1;
        aes_key.done_sid <= key_sid;
        @(posedge clk);
        aes_key.done <= 1'b0;
      end
    end
  end

  // Receive facts: the acknowledged point and the peer window
  initial begin
    ackupd.valid = 1'b0;
    ackupd.sid = '0;
    ackupd.una_valid = 1'b0;
    ackupd.snd_una = '0;
    ackupd.peer_wnd = '0;
    ackupd.rcv_nxt = '0;
  end

  task automatic ack(sid_t sid, logic [31:0] una, logic [31:0] wnd, logic [31:0] rcv);
    ackupd.valid <= 1'b1;
    ackupd.sid <= sid;
    ackupd.una_valid <= 1'b1;
    ackupd.snd_una <= una;
    ackupd.peer_wnd <= wnd;
    ackupd.rcv_nxt <= rcv;
    @(posedge clk);
    ackupd.valid <= 1'b0;
    ackupd.una_valid <= 1'b0;
    $display("[%0d] ack session %0d una %08x window %0d", cycle, sid, una, wnd);
  endtask

  // Handback requests from the timers
  initial begin
    tmr_req.valid = 1'b0;
    tmr_req.sid = '0;
    tmr_req.kind = TMR_ACK_NOW;
    tmr_req.reason = HB_HOST;
  end

  task automatic timer_handback(sid_t sid, handback_reason_e reason);
    tmr_req.valid <= 1'b1;
    tmr_req.sid <= sid;
    tmr_req.kind <= TMR_HANDBACK;
    tmr_req.reason <= reason;
    @(posedge clk);
    while (!tmr_req.ready) @(posedge clk);
    tmr_req.valid <= 1'b0;
    $display("[%0d] timer handback of session %0d reason %0d", cycle, sid, reason);
  endtask

  // Record gives to the cipher
  typedef struct packed {
    sid_t sid;
    rec_t rec;
    logic hold;
  } give_t;
  give_t gives[$];

  always @(posedge clk) begin
    if (rec.give) begin
      gives.push_back('{sid: rec.give_sid, rec: rec.give_rec, hold: rec.give_hold});
      $display("[%0d] give session %0d record %0d hold %0d", cycle, rec.give_sid, rec.give_rec,
               rec.give_hold);
    end
  end

  // Report each given slot rebuilt a fixed time later, as the keystream buffer would
  localparam int RebuildCycles = 24;
  typedef struct {
    int   due;
    sid_t sid;
    rec_t rec;
  } rebuild_t;
  rebuild_t rebuilds[$];

  initial begin
    gh_rdy.ks_built = 1'b0;
    gh_rdy.ks_built_sid = '0;
    gh_rdy.ks_built_slot = 1'b0;
    gh_rdy.ks_built_rec = '0;
  end

  always @(posedge clk) begin
    if (rec.give) begin
      rebuilds.push_back('{due: cycle + RebuildCycles, sid: rec.give_sid, rec: rec.give_rec + 2
                         });
    end
    gh_rdy.ks_built <= 1'b0;
    if (rebuilds.size() != 0 && rebuilds[0].due <= cycle) begin
      gh_rdy.ks_built <= 1'b1;
      gh_rdy.ks_built_sid <= rebuilds[0].sid;
      gh_rdy.ks_built_slot <= rebuilds[0].rec[0];
      gh_rdy.ks_built_rec <= rebuilds[0].rec;
      void'(rebuilds.pop_front());
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ptp_time <= {48'd5, 32'(cycle * 2)};
  end

  // Watchdog
  initial begin
    #100000;
    $display("ERROR: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR: %s", text);
  endtask

  // Completions and events seen
  typedef struct packed {
    tag_t tag;
    opcode_e opcode;
    status_e status;
    logic [63:0] detail;
  } done_t_q;
  done_t_q dones[$];
  typedef struct {
    logic [1:0][127:0] beats;
    logic two;
    int cycle;
  } evt_rec_t;
  evt_rec_t events[$];

  always @(posedge clk) begin
    if (done.valid && done.ready) begin
      dones.push_back('{tag: done.tag, opcode: done.opcode, status: done.status,
                      detail: done.detail});
    end
    if (evt.valid && evt.ready) begin
      events.push_back('{beats: evt.beats, two: evt.two_beats, cycle: cycle});
    end
  end

  // Frame builder model: one frame at a time
  typedef struct {
    logic [3:0] id;
    job_kind_e kind;
    sid_t sid;
    mode_e mode;
    spec_e spec;
    logic [31:0] seq;
    logic [15:0] ip_id;
    logic [15:0] pay_len;
    logic [7:0] tcp_flags;
    rec_t rec_seq;
    logic [HbufAddrW-1:0] hbuf_offset;
    logic [RecBytesW-1:0] rec_off;
    logic [RecBytesW-1:0] rec_len;
    logic alt_valid;
    logic [3:0] alt_lead;
    logic [31:0] alt_seq;
  } job_rec_t;
  job_rec_t jobs[$];
  job_rec_t seen_jobs[$];

  // Frames ended by the frame builder model, sent whole, aborted or dropped
  typedef struct {
    sid_t sid;
    job_kind_e kind;
    logic [15:0] pay_len;
    bit committed;
    bit dropped;
    int cycle;
  } end_rec_t;
  end_rec_t ends[$];
  logic [15:0] go_seen;
  logic [15:0] go_ok_seen;
  logic [15:0] aborted_ids;
  int job_cycle[$];

  logic busy;
  logic hold_builder;
  int hit_seen_cycle;

  // The hit is registered on entry and the job builder samples the session a cycle
  // before it builds the job
  localparam int HitToJobLimit = 4;
  localparam logic [31:0] PeerSeq = 32'h2000;

  assign job.ready = !busy && !hold_builder;

  // The template unit takes every preparation, with a free cycle after a TLS one
  always @(posedge clk) prep.ready <= !rst && !(prep.valid && prep.ready && prep.tls);
  // The frame builder model copies no payload, so its ring write FIFO never fills
  assign job.copy_room = 16'hffff;
  assign job.port_free_in = '0;
  assign job.abort_free_in = '0;

  always @(posedge clk) begin
    if (hit.valid && hit.ready) begin
      hit_seen_cycle <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      go_seen <= '0;
      go_ok_seen <= '0;
    end else begin
      if (job.valid && job.ready) begin
        job_rec_t r;
        r = '{
            id: job.id,
            kind: job.kind,
            sid: job.sid,
            mode: job.mode,
            spec: job.spec,
            seq: job.seq,
            ip_id: job.ip_id,
            pay_len: job.pay_len,
            tcp_flags: job.tcp_flags,
            rec_seq: job.rec_seq,
            hbuf_offset: job.hbuf_offset,
            rec_off: job.rec_off,
            rec_len: job.rec_len,
            alt_valid: job.alt_valid,
            alt_lead: job.alt_lead_id,
            alt_seq: job.alt_seq
        };
        jobs.push_back(r);
        seen_jobs.push_back(r);
        job_cycle.push_back(cycle);
        $display(
            "[%0d] job id=%0d kind=%0d sid=%0d seq=%08x ip_id=%04x len=%0d alt=%0d alt_seq=%08x rec=%0d rec_off=%0d rec_len=%0d hbuf=%04x",
            cycle, job.id, job.kind, job.sid, job.seq, job.ip_id, job.pay_len, job.alt_valid,
            job.alt_seq, job.rec_seq, job.rec_off, job.rec_len, job.hbuf_offset);
      end
      if (job.go_valid) begin
        go_seen[job.go_id] <= 1'b1;
        go_ok_seen[job.go_id] <= job.go_ok;
        $display("[%0d] verdict id=%0d ok=%0d reason=%0d", cycle, job.go_id, job.go_ok,
                 job.go_reason);
      end
    end
  end

  initial begin
    frame_done.pass_valid = 1'b0;
    frame_done.valid = 1'b0;
    aborted_ids = '0;
    hold_builder = 1'b0;
    busy = 1'b0;
    forever begin
      job_rec_t r;
      logic [31:0] seq;
      logic commit;
      logic dropped;
      @(posedge clk);
      if (jobs.size() == 0) continue;
      busy <= 1'b1;
      r = jobs[0];
      seq = (r.alt_valid && aborted_ids[r.alt_lead]) ? r.alt_seq : r.seq;
      // A job of a stopped session is dropped before its first beat
      dropped = job.stop[r.sid];
      if (!dropped) repeat (7) @(posedge clk);
      commit = !dropped;
      if (dropped) begin
        $display("[%0d] drop id=%0d kind=%0d sid=%0d", cycle, r.id, r.kind, r.sid);
      end else if (r.kind == JOB_FIRE && r.spec == SPEC_HEADER) begin
        if (!go_seen[r.id]) fail("verdict missing at the checksum beat");
        commit = go_ok_seen[r.id];
      end
      go_seen[r.id] = 1'b0;
      if (commit) begin
        frame_done.pass_valid <= 1'b1;
        frame_done.pass_id <= r.id;
        @(posedge clk);
        frame_done.pass_valid <= 1'b0;
        repeat (int'(r.pay_len) / 8) @(posedge clk);
      end
      aborted_ids[r.id] = !commit;
      frame_done.valid <= 1'b1;
      frame_done.id <= r.id;
      frame_done.kind <= r.kind;
      frame_done.sid <= r.sid;
      frame_done.committed <= commit;
      frame_done.stale <= 1'b0;
      frame_done.seq <= seq;
      frame_done.pay_len <= r.pay_len;
      frame_done.pay_sum <= '0;
      frame_done.ctr_mask <= '0;
      frame_done.time_first_beat <= ptp_time;
      frame_done.tod_bcd <= '0;
      ends.push_back('{sid: r.sid, kind: r.kind, pay_len: r.pay_len, committed: commit,
                     dropped: dropped, cycle: cycle});
      @(posedge clk);
      frame_done.valid <= 1'b0;
      void'(jobs.pop_front());
      busy <= 1'b0;
    end
  end

  // Command driver
  task automatic send_cmd(logic [CmdMaxWords-1:0][127:0] words, int nwords);
    cmd.valid  <= 1'b1;
    cmd.words  <= words;
    cmd.nwords <= 4'(nwords);
    @(posedge clk);
    while (!cmd.ready) @(posedge clk);
    cmd.valid <= 1'b0;
  endtask

  task automatic wait_done(tag_t tag, status_e status, logic [63:0] detail, bit check_detail);
    int waited = 0;
    while (1) begin
      foreach (dones[i]) begin
        if (dones[i].tag == tag) begin
          if (dones[i].status != status)
            fail($sformatf("tag %0d status %0d, expected %0d", tag, dones[i].status, status));
          if (check_detail && dones[i].detail != detail)
            fail($sformatf("tag %0d detail %0d, expected %0d", tag, dones[i].detail, detail));
          dones.delete(i);
          $display("[%0d] done tag=%0d status=%0d", cycle, tag, status);
          return;
        end
      end
      @(posedge clk);
      if (++waited > 2000) begin
        fail($sformatf("no completion for tag %0d", tag));
        return;
      end
    end
  endtask

  task automatic fire(trg_t trg, logic [TmplLenW-1:0] len, spec_e spec, gen_t g);
    fire_on('0, trg, len, spec, g);
  endtask

  task automatic fire_on(sid_t sid, trg_t trg, logic [TmplLenW-1:0] len, spec_e spec, gen_t g);
    hit.valid <= 1'b1;
    hit.trg <= trg;
    hit.tmpl <= tmpl_t'(trg);
    hit.sid <= sid;
    hit.gen <= g;
    hit.spec <= spec;
    hit.ctr_mask <= '0;
    hit.tmpl_len <= len;
    hit.tick <= '0;
    hit.tick_first <= 1'b1;
    hit.tick_last <= 1'b1;
    hit.refuse <= 1'b0;
    hit.reason <= RSN_PEER_WINDOW;
    @(posedge clk);
    while (!hit.ready) @(posedge clk);
    hit.valid <= 1'b0;
  endtask

  task automatic expect_fired(trg_t trg, logic [31:0] seq, int len);
    foreach (events[i]) begin
      evt_fired_b0_t b0;
      evt_fired_b1_t b1;
      b0 = events[i].beats[0];
      b1 = events[i].beats[1];
      if (b0.etype == EVT_FIRED && b0.trg == trg) begin
        if (b1.seq != seq || b1.len != 16'(len))
          fail($sformatf(
               "FIRED %0d seq %08x len %0d, expected %08x %0d", trg, b1.seq, b1.len, seq, len));
        else $display("FIRED trigger %0d seq %08x len %0d as expected", trg, seq, len);
        events.delete(i);
        return;
      end
    end
    fail($sformatf("no FIRED for trigger %0d", trg));
  endtask

  task automatic expect_fired_rec(trg_t trg, logic [31:0] seq, int len, rec_t rec_seq);
    foreach (events[i]) begin
      evt_fired_b0_t b0;
      evt_fired_b1_t b1;
      b0 = events[i].beats[0];
      b1 = events[i].beats[1];
      if (b0.etype == EVT_FIRED && b0.trg == trg) begin
        if (b1.seq != seq || b1.len != 16'(len) || b0.rec != rec_seq)
          fail($sformatf(
               "FIRED %0d seq %08x len %0d record %0d, expected %08x %0d %0d",
               trg,
               b1.seq,
               b1.len,
               b0.rec,
               seq,
               len,
               rec_seq
               ));
        else
          $display(
              "FIRED trigger %0d seq %08x len %0d record %0d as expected", trg, seq, len, rec_seq
          );
        events.delete(i);
        return;
      end
    end
    fail($sformatf("no FIRED for trigger %0d", trg));
  endtask

  task automatic expect_refused(trg_t trg, refuse_reason_e reason);
    foreach (events[i]) begin
      evt_refused_t r;
      r = events[i].beats[0];
      if (r.etype == EVT_REFUSED && r.trg == trg) begin
        if (r.reason != reason)
          fail($sformatf("REFUSED %0d reason %0d, expected %0d", trg, r.reason, reason));
        else $display("REFUSED trigger %0d reason %0d as expected", trg, reason);
        events.delete(i);
        return;
      end
    end
    fail($sformatf("no REFUSED for trigger %0d", trg));
  endtask


  // Install a session and check the generation it reports
  task automatic install_session(sid_t sid, mode_e mode, logic [15:0] mss, logic [31:0] snd_nxt,
                                 logic [15:0] peer_wnd, rec_t rec_seq, tag_t tag, gen_t g);
    logic [CmdMaxWords-1:0][127:0] words;
    cmd_install_w0_t w0;
    cmd_install_w1_t w1;
    cmd_install_w2_t w2;
    cmd_install_w3_t w3;
    cmd_install_w6_t w6;
    cmd_install_w7_t w7;
    w0 = '0;
    w0.opcode = OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.tag = tag;
    w0.sid = sid;
    w0.mode = mode;
    w0.ts_en = 1'b1;
    w0.mss = mss;
    w1 = '0;
    w1.dst_mac = 48'h0a0b0c0d0e0f;
    w1.src_mac = 48'h0200_0000_0001;
    w2 = '0;
    w2.snd_nxt = snd_nxt;
    w2.src_ip = 32'h0a010007;
    w2.dst_ip = 32'h0a090402;
    w3 = '0;
    w3.rcv_nxt = PeerSeq;
    w3.peer_wnd = peer_wnd;
    w3.rcv_wnd = 16'd4096;
    w3.rec_seq = rec_seq;
    w6 = '0;
    w6.iv = 96'h0102_0304_0506_0708_090a_0b0c;
    w7 = '0;
    w7.ring_log2 = 8'd16;
    w7.ip_id = 16'h0200;
    words = '0;
    words[0] = w0;
    words[1] = w1;
    words[2] = w2;
    words[3] = w3;
    words[4] = 128'h0011_2233_4455_6677_8899_aabb_ccdd_eeff;
    words[5] = 128'h0;
    words[6] = w6;
    words[7] = w7;
    send_cmd(words, 8);
    wait_done(tag, ST_OK, 64'(g), 1'b1);
  endtask

  task automatic host_send(sid_t sid, tag_t tag, logic [HbufAddrW-1:0] offset, logic [15:0] len);
    logic [CmdMaxWords-1:0][127:0] words;
    cmd_send_t send;
    send = '0;
    send.opcode = OP_HOST_SEND;
    send.words = 8'd1;
    send.tag = tag;
    send.sid = sid;
    send.hbuf_offset = offset;
    send.len = len;
    words = '0;
    words[0] = send;
    send_cmd(words, 1);
  endtask

  task automatic host_handback(sid_t sid, tag_t tag);
    logic [CmdMaxWords-1:0][127:0] words;
    cmd_handback_t hb;
    hb = '0;
    hb.opcode = OP_SESS_HANDBACK;
    hb.words = 8'd1;
    hb.tag = tag;
    hb.sid = sid;
    words = '0;
    words[0] = hb;
    send_cmd(words, 1);
  endtask

  // Count the segment jobs of a session from a point in the job list
  function automatic int segments_since(sid_t sid, int first);
    int count = 0;
    for (int i = first; i < seen_jobs.size(); i++) begin
      if (seen_jobs[i].kind == JOB_HOST_SEG && seen_jobs[i].sid == sid) count++;
    end
    return count;
  endfunction

  // Check the segments of one message against its cut into mss pieces. A TLS
  // message is one record of len + 22 bytes, every segment names the message's
  // first buffer byte and its own offset in the record.
  task automatic expect_message(string name, sid_t sid, int first, int len, bit tls, int mss,
                                logic [31:0] seq, logic [HbufAddrW-1:0] hbuf, rec_t rec_seq,
                                output int next);
    int record_bytes;
    int offset;
    int index;
    record_bytes = tls ? len + TlsOverhead : len;
    offset = 0;
    index = first;
    while (offset < record_bytes) begin
      int expect_len;
      logic [7:0] expect_flags;
      job_rec_t r;
      while (index < seen_jobs.size() &&
             !(seen_jobs[index].kind == JOB_HOST_SEG && seen_jobs[index].sid == sid))
      index++;
      if (index >= seen_jobs.size()) begin
        fail($sformatf("%s: segment at record offset %0d missing", name, offset));
        next = index;
        return;
      end
      r = seen_jobs[index];
      expect_len = (record_bytes - offset > mss) ? mss : record_bytes - offset;
      expect_flags = (offset + expect_len == record_bytes) ? 8'((1 << TcpAck) | (1 << TcpPsh)) :
          8'(1 << TcpAck);
      if (r.seq != seq + 32'(offset) || int'(r.pay_len) != expect_len ||
          r.tcp_flags != expect_flags || r.alt_valid)
        fail($sformatf(
             "%s: segment at %0d has seq %08x len %0d flags %02x alt %0d, expected %08x %0d %02x 0",
             name,
             offset,
             r.seq,
             r.pay_len,
             r.tcp_flags,
             r.alt_valid,
             seq + 32'(offset),
             expect_len,
             expect_flags
             ));
      if (tls) begin
        if (int'(r.rec_off) != offset || int'(r.rec_len) != len || r.hbuf_offset != hbuf ||
            r.rec_seq != rec_seq)
          fail($sformatf(
               "%s: segment at %0d has record %0d offset %0d length %0d buffer %04x, expected %0d %0d %0d %04x",
               name,
               offset,
               r.rec_seq,
               r.rec_off,
               r.rec_len,
               r.hbuf_offset,
               rec_seq,
               offset,
               len,
               hbuf
               ));
      end else begin
        if (r.rec_off != '0 || r.rec_len != '0 || r.hbuf_offset != hbuf + HbufAddrW'(offset))
          fail($sformatf(
               "%s: plain segment at %0d has record offset %0d length %0d buffer %04x",
               name,
               offset,
               r.rec_off,
               r.rec_len,
               r.hbuf_offset
               ));
      end
      offset += expect_len;
      index++;
    end
    $display("%s: %0d bytes in segments of at most %0d as expected", name, record_bytes, mss);
    next = index;
  endtask

  // Take the HANDBACK event of a session
  task automatic expect_handback(sid_t sid, handback_reason_e reason, logic [31:0] snd_nxt,
                                 rec_t rec_seq, logic [15:0] partial, bit check_rec);
    foreach (events[i]) begin
      evt_handback_b0_t b0;
      evt_handback_b1_t b1;
      b0 = events[i].beats[0];
      b1 = events[i].beats[1];
      if (b0.etype == EVT_HANDBACK && b0.sid == sid) begin
        if (b0.reason != reason || b0.snd_nxt != snd_nxt || b1.partial_bytes != partial ||
            (check_rec && b1.rec_seq != rec_seq))
          fail($sformatf(
               "HANDBACK of %0d: reason %0d snd_nxt %08x record %0d partial %0d, expected %0d %08x %0d %0d",
               sid,
               b0.reason,
               b0.snd_nxt,
               b1.rec_seq,
               b1.partial_bytes,
               reason,
               snd_nxt,
               rec_seq,
               partial
               ));
        else
          $display(
              "HANDBACK of %0d reason %0d snd_nxt %08x record %0d partial %0d as expected",
              sid,
              reason,
              snd_nxt,
              b1.rec_seq,
              partial
          );
        events.delete(i);
        return;
      end
    end
    fail($sformatf("no HANDBACK for session %0d", sid));
  endtask

  // Compare the record gives with those expected, in order
  give_t gives_expected[$];

  function automatic void expect_give(sid_t sid, rec_t rec_seq, logic hold);
    gives_expected.push_back('{sid: sid, rec: rec_seq, hold: hold});
  endfunction

  task automatic check_gives(string name);
    if (gives.size() != gives_expected.size())
      fail($sformatf("%s: %0d record gives, expected %0d", name, gives.size(), gives_expected.size()
           ));
    for (int i = 0; i < gives.size() && i < gives_expected.size(); i++) begin
      if (gives[i] != gives_expected[i])
        fail($sformatf(
             "%s: give %0d is session %0d record %0d hold %0d, expected %0d %0d %0d",
             name,
             i,
             gives[i].sid,
             gives[i].rec,
             gives[i].hold,
             gives_expected[i].sid,
             gives_expected[i].rec,
             gives_expected[i].hold
             ));
    end
    if (errors == 0) $display("%s: %0d record gives as expected", name, gives.size());
    gives.delete();
    gives_expected.delete();
  endtask

  task automatic wait_segments(sid_t sid, int first, int count, int limit);
    int waited = 0;
    while (segments_since(
        sid, first
    ) < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Hold or release the frame builder model between clock edges
  task automatic hold(bit on);
    @(negedge clk);
    hold_builder = on;
  endtask

  // Stop a session at once during a message. The frame builder model is held
  // once held_after segments have gone to it, so that the later segments wait
  // in the session unit's output stages, and released after the stop. The
  // expected outcome follows from the segments that started before the stop:
  // the message completes only if all of them did, the cut record counts as
  // consumed only if one of its bytes was sent, and the handback comes after
  // the last drop.
  task automatic stop_in_message(string name, sid_t sid, mode_e mode, logic [31:0] nxt,
                                 rec_t rec_seq, tag_t tag, logic [HbufAddrW-1:0] offset,
                                 logic [15:0] len, int held_after, handback_reason_e reason,
                                 int drops_min);
    int first_end;
    int sent;
    int drops;
    int last_end;
    bit tls;
    int record_bytes;
    bit whole;
    tls = (mode != MODE_TCP);
    record_bytes = tls ? int'(len) + TlsOverhead : int'(len);
    first_end = ends.size();
    if (held_after == 0) hold(1'b1);
    host_send(sid, tag, offset, len);
    if (held_after > 0) begin
      int first = seen_jobs.size();
      wait_segments(sid, first, held_after, 400);
      hold(1'b1);
    end
    for (int i = 0; i < 200 && !job.valid; i++) @(posedge clk);
    timer_handback(sid, reason);
    repeat (60) @(posedge clk);
    hold(1'b0);
    repeat (300) @(posedge clk);
    sent = 0;
    drops = 0;
    last_end = 0;
    for (int i = first_end; i < ends.size(); i++) begin
      if (ends[i].sid == sid) begin
        if (ends[i].kind == JOB_HOST_SEG && ends[i].committed) sent += int'(ends[i].pay_len);
        if (ends[i].dropped) drops++;
        last_end = ends[i].cycle;
      end
    end
    whole = (sent == record_bytes);
    $display("%s: %0d of %0d record bytes sent, %0d jobs dropped", name, sent, record_bytes, drops);
    if (drops < drops_min)
      fail($sformatf("%s: %0d jobs dropped, expected %0d or more", name, drops, drops_min));
    if (whole) wait_done(tag, ST_OK, 64'(len), 1'b1);
    else wait_done(tag, ST_HANDED_BACK, 64'(sent), 1'b1);
    foreach (events[i]) begin
      evt_handback_b0_t b0;
      b0 = events[i].beats[0];
      if (b0.etype == EVT_HANDBACK && b0.sid == sid && events[i].cycle <= last_end)
        fail($sformatf(
             "%s: HANDBACK at cycle %0d, before the last frame end at %0d",
             name,
             events[i].cycle,
             last_end
             ));
    end
    expect_handback(sid, reason, nxt + 32'(sent), (tls && sent > 0) ? rec_seq + 1'b1 : rec_seq,
                    whole ? 16'd0 : 16'(sent), tls);
  endtask

  initial begin
    logic [CmdMaxWords-1:0][127:0] words;
    cmd_install_w0_t w0;
    cmd_install_w1_t w1;
    cmd_install_w2_t w2;
    cmd_install_w3_t w3;
    cmd_install_w7_t w7;
    cmd_send_t send;
    cmd_handback_t hb;
    int hit_cycle;
    evt_handback_b0_t hb0;
    bit found;
    int first;
    int next;
    logic [31:0] nxt;

    rst = 1'b1;
    cmd.valid = 1'b0;
    hit.valid = 1'b0;
    hit.busy = '0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Install session 0: window 300 bytes from snd_nxt 0x1000
    $display("step: install");
    w0 = '0;
    w0.opcode = OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.tag = 16'd1;
    w0.sid = '0;
    w0.mode = MODE_TCP;
    w0.ts_en = 1'b1;
    w0.mss = 16'd1000;
    w1 = '0;
    w1.dst_mac = 48'h0a0b0c0d0e0f;
    w1.src_mac = 48'h0200_0000_0001;
    w2 = '0;
    w2.snd_nxt = 32'h1000;
    w2.src_ip = 32'h0a010007;
    w2.dst_ip = 32'h0a090402;
    w3 = '0;
    w3.rcv_nxt = 32'h2000;
    w3.peer_wnd = 16'd300;
    w3.rcv_wnd = 16'd4096;
    w7 = '0;
    w7.ring_log2 = 8'd16;
    w7.ip_id = 16'h0100;
    words = '0;
    words[0] = w0;
    words[1] = w1;
    words[2] = w2;
    words[3] = w3;
    words[7] = w7;
    send_cmd(words, 8);
    wait_done(16'd1, ST_OK, 64'd1, 1'b1);

    // Fire with spec=header and measure hit to job
    $display("step: single fire");
    hit_cycle = cycle;
    fire(12'd1, 9'd100, SPEC_HEADER, 4'd1);
    repeat (40) @(posedge clk);
    if (seen_jobs.size() != 1) fail("first fire gave no job");
    else begin
      if (seen_jobs[0].seq != 32'h1000 || seen_jobs[0].ip_id != 16'h0100 || seen_jobs[0].pay_len != 16'd100)
        fail("first fire job fields");
      $display("FIGURE sess_hit_to_job_cycles %0d cycles limit %0d", job_cycle[0] - hit_seen_cycle,
               HitToJobLimit);
      if (job_cycle[0] - hit_seen_cycle > HitToJobLimit)
        fail($sformatf("hit to job over %0d cycles", HitToJobLimit));
    end
    expect_fired(12'd1, 32'h1000, 100);

    // Two hits on one tick: the first overruns the window and aborts
    $display("step: second fire with the first aborting");
    fire(12'd2, 9'd250, SPEC_HEADER, 4'd1);
    fire(12'd3, 9'd100, SPEC_HEADER, 4'd1);
    repeat (300) @(posedge clk);
    if (seen_jobs.size() != 3) fail("second tick jobs missing");
    else begin
      if (seen_jobs[1].seq != 32'h1064) fail("leader seq");
      if (!seen_jobs[2].alt_valid || seen_jobs[2].alt_seq != 32'h1064 || seen_jobs[2].seq != 32'h115e)
        fail("follower variants");
      if (seen_jobs[2].ip_id != 16'h0102) fail("follower primary IP ID");
    end
    expect_refused(12'd2, RSN_PEER_WINDOW);
    expect_fired(12'd3, 32'h1064, 100);

    // A stale generation is refused at once
    $display("step: stale generation");
    fire(12'd4, 9'd10, SPEC_HEADER, 4'd2);
    repeat (10) @(posedge clk);
    expect_refused(12'd4, RSN_SESSION);

    // Host send of one segment
    $display("step: host send");
    send = '0;
    send.opcode = OP_HOST_SEND;
    send.words = 8'd1;
    send.tag = 16'd2;
    send.sid = '0;
    send.hbuf_offset = 16'h0040;
    send.len = 16'd50;
    words = '0;
    words[0] = send;
    send_cmd(words, 1);
    wait_done(16'd2, ST_OK, 64'd50, 1'b1);
    if (seen_jobs.size() != 4 || seen_jobs[3].seq != 32'h10c8 || seen_jobs[3].pay_len != 16'd50)
      fail("host segment job");

    // Handback reports the committed state
    $display("step: handback");
    hb = '0;
    hb.opcode = OP_SESS_HANDBACK;
    hb.words = 8'd1;
    hb.tag = 16'd3;
    hb.sid = '0;
    words = '0;
    words[0] = hb;
    send_cmd(words, 1);
    wait_done(16'd3, ST_OK, '0, 1'b0);
    found = 1'b0;
    foreach (events[i]) begin
      hb0 = events[i].beats[0];
      if (hb0.etype == EVT_HANDBACK) begin
        found = 1'b1;
        if (hb0.snd_nxt != 32'h10fa || hb0.reason != HB_HOST) fail("HANDBACK fields");
        else $display("HANDBACK snd_nxt %08x as expected", hb0.snd_nxt);
      end
    end
    if (!found) fail("no HANDBACK event");

    // A send after handback is refused
    send.tag = 16'd4;
    words[0] = send;
    send_cmd(words, 1);
    wait_done(16'd4, ST_HANDED_BACK, '0, 1'b0);

    // Refuse a handback past the last session, which only a reduced build can address
    if (CfgSessions < 2 ** SidW) begin
      $display("step: handback past the last session");
      hb.tag   = 16'd5;
      hb.sid   = sid_t'(CfgSessions);
      words[0] = hb;
      send_cmd(words, 1);
      wait_done(16'd5, ST_BAD_FIELD, '0, 1'b0);
    end else begin
      $display("step: handback past the last session skipped, every session number is in range");
    end


    // TLS session 1, whose sequence numbers cross a 64 KiB boundary
    $display("step: install a TLS session");
    install_session(1, MODE_AES128, 16'd500, 32'h0000_fe00, 16'd8000, 64'd7, 16'd20, 4'd1);
    nxt = 32'h0000_fe00;

    // Send a record of one segment
    $display("step: TLS record in one segment");
    first = seen_jobs.size();
    host_send(1, 16'd21, 16'h0100, 16'd100);
    wait_done(16'd21, ST_OK, 64'd100, 1'b1);
    expect_message("single-segment record", 1, first, 100, 1'b1, 500, nxt, 16'h0100, 64'd7, next);
    expect_give(1, 64'd7, 1'b0);
    nxt += 32'd122;

    // Send a record of three segments
    $display("step: TLS record in three segments");
    first = seen_jobs.size();
    host_send(1, 16'd22, 16'h0200, 16'd1178);
    wait_done(16'd22, ST_OK, 64'd1178, 1'b1);
    expect_message("three-segment record", 1, first, 1178, 1'b1, 500, nxt, 16'h0200, 64'd8, next);
    expect_give(1, 64'd8, 1'b0);
    nxt += 32'd1200;

    // Start a record alone in a window of 600 bytes, shrink it, then open it
    $display("step: peer window shrinking in mid-record");
    ack(1, nxt, 32'd600, PeerSeq);
    repeat (10) @(posedge clk);
    first = seen_jobs.size();
    host_send(1, 16'd23, 16'h0300, 16'd1478);
    wait_segments(1, first, 1, 300);
    repeat (200) @(posedge clk);
    if (segments_since(1, first) != 1)
      fail($sformatf("window of 600 bytes let %0d segments go", segments_since(1, first)));
    ack(1, nxt, 32'd200, PeerSeq);
    repeat (200) @(posedge clk);
    if (segments_since(1, first) != 1)
      fail($sformatf("shrunk window let %0d segments go", segments_since(1, first)));
    ack(1, nxt + 32'd500, 32'd1000, PeerSeq);
    wait_done(16'd23, ST_OK, 64'd1478, 1'b1);
    expect_message("record under a shrinking window", 1, first, 1478, 1'b1, 500, nxt, 16'h0300,
                   64'd9, next);
    expect_give(1, 64'd9, 1'b0);
    nxt += 32'd1500;

    // A fire that arrives once the record has started waits behind its last segment
    $display("step: fire during a started record");
    ack(1, nxt, 32'd8000, PeerSeq);
    hold_builder <= 1'b1;
    first = seen_jobs.size();
    host_send(1, 16'd24, 16'h0400, 16'd1478);
    repeat (40) @(posedge clk);
    fire_on(1, 12'd10, 9'd100, SPEC_HEADER, 4'd1);
    repeat (40) @(posedge clk);
    hold_builder <= 1'b0;
    wait_done(16'd24, ST_OK, 64'd1478, 1'b1);
    repeat (200) @(posedge clk);
    expect_message("record ahead of a fire", 1, first, 1478, 1'b1, 500, nxt, 16'h0400, 64'd10,
                   next);
    found = 1'b0;
    for (int i = first; i < seen_jobs.size(); i++) begin
      if (seen_jobs[i].kind == JOB_FIRE && seen_jobs[i].sid == 1) begin
        found = 1'b1;
        if (i < next) fail("fire went before the last segment of the started record");
        if (seen_jobs[i].seq != nxt + 32'd1500 || seen_jobs[i].rec_seq != 64'd11 ||
            seen_jobs[i].pay_len != 16'd122 || seen_jobs[i].alt_valid)
          fail($sformatf(
               "fire behind the record: seq %08x record %0d len %0d alt %0d",
               seen_jobs[i].seq,
               seen_jobs[i].rec_seq,
               seen_jobs[i].pay_len,
               seen_jobs[i].alt_valid
               ));
      end
    end
    if (!found) fail("no fire job behind the record");
    expect_fired_rec(12'd10, nxt + 32'd1500, 122, 64'd11);
    expect_give(1, 64'd10, 1'b0);
    expect_give(1, 64'd11, 1'b1);
    nxt += 32'd1622;

    // A fire refused at its checksum beat leaves its record to the message behind it
    $display("step: message behind a fire that aborts");
    ack(1, nxt, 32'd100, PeerSeq);
    repeat (10) @(posedge clk);
    hold_builder <= 1'b1;
    first = seen_jobs.size();
    fire_on(1, 12'd11, 9'd200, SPEC_HEADER, 4'd1);
    repeat (10) @(posedge clk);
    host_send(1, 16'd25, 16'h0500, 16'd20);
    repeat (60) @(posedge clk);
    if (seen_jobs.size() != first) fail("a job left while the builder was held");
    hold_builder <= 1'b0;
    wait_done(16'd25, ST_OK, 64'd20, 1'b1);
    expect_refused(12'd11, RSN_PEER_WINDOW);
    if (seen_jobs.size() < first + 2 || seen_jobs[first].kind != JOB_FIRE)
      fail("the aborting fire did not go first");
    expect_message("record behind an aborted fire", 1, first, 20, 1'b1, 500, nxt, 16'h0500, 64'd12,
                   next);
    expect_give(1, 64'd12, 1'b0);
    nxt += 32'd42;
    ack(1, nxt, 32'd8000, PeerSeq);
    fire_on(1, 12'd12, 9'd50, SPEC_HEADER, 4'd1);
    repeat (200) @(posedge clk);
    expect_fired_rec(12'd12, nxt, 72, 64'd13);
    expect_give(1, 64'd13, 1'b1);
    nxt += 32'd72;

    // RST after two of four segments: the record counts as consumed
    $display("step: RST in mid-record");
    ack(1, nxt, 32'd1000, PeerSeq);
    first = seen_jobs.size();
    host_send(1, 16'd26, 16'h0600, 16'd1978);
    host_send(1, 16'd27, 16'h0700, 16'd10);
    wait_segments(1, first, 2, 400);
    repeat (200) @(posedge clk);
    if (segments_since(1, first) != 2)
      fail($sformatf("window of 1000 bytes let %0d segments go", segments_since(1, first)));
    for (int i = first, k = 0; i < seen_jobs.size(); i++) begin
      if (seen_jobs[i].kind == JOB_HOST_SEG && seen_jobs[i].sid == 1) begin
        if (seen_jobs[i].seq != nxt + 32'(500 * k) || seen_jobs[i].pay_len != 16'd500 ||
            seen_jobs[i].rec_off != RecBytesW'(500 * k) || seen_jobs[i].rec_len != 15'd1978 ||
            seen_jobs[i].rec_seq != 64'd14 || seen_jobs[i].hbuf_offset != 16'h0600)
          fail($sformatf("segment %0d of the cut record", k));
        k++;
      end
    end
    timer_handback(1, HB_RST);
    wait_done(16'd26, ST_HANDED_BACK, 64'd1000, 1'b1);
    wait_done(16'd27, ST_HANDED_BACK, 64'd0, 1'b1);
    repeat (20) @(posedge clk);
    expect_handback(1, HB_RST, nxt + 32'd1000, 64'd15, 16'd1000, 1'b1);
    expect_give(1, 64'd14, 1'b0);
    check_gives("AES-128 session");

    // Reinstall as plain TCP: no record state is left behind
    $display("step: reinstall as plain TCP");
    install_session(1, MODE_TCP, 16'd500, 32'h2000_0000, 16'd8000, 64'd0, 16'd30, 4'd2);
    first = seen_jobs.size();
    host_send(1, 16'd31, 16'h0200, 16'd1200);
    wait_done(16'd31, ST_OK, 64'd1200, 1'b1);
    expect_message("plain message after reinstall", 1, first, 1200, 1'b0, 500, 32'h2000_0000,
                   16'h0200, 64'd0, next);
    fire_on(1, 12'd13, 9'd100, SPEC_HEADER, 4'd2);
    repeat (200) @(posedge clk);
    expect_fired(12'd13, 32'h2000_04b0, 100);
    fire_on(1, 12'd14, 9'd10, SPEC_HEADER, 4'd1);
    repeat (20) @(posedge clk);
    expect_refused(12'd14, RSN_SESSION);
    check_gives("plain session");
    host_handback(1, 16'd32);
    wait_done(16'd32, ST_OK, '0, 1'b0);
    expect_handback(1, HB_HOST, 32'h2000_0514, '0, 16'd0, 1'b0);

    // Reinstall as AES-256 from record 100
    $display("step: reinstall as AES-256");
    install_session(1, MODE_AES256, 16'd500, 32'h3000_0000, 16'd8000, 64'd100, 16'd33, 4'd3);
    nxt   = 32'h3000_0000;
    first = seen_jobs.size();
    host_send(1, 16'd34, 16'h0300, 16'd600);
    wait_done(16'd34, ST_OK, 64'd600, 1'b1);
    expect_message("AES-256 record after reinstall", 1, first, 600, 1'b1, 500, nxt, 16'h0300,
                   64'd100, next);
    expect_give(1, 64'd100, 1'b0);
    nxt += 32'd622;

    // FIN after the first of two segments: the record is finished before the handback
    $display("step: FIN in mid-record");
    ack(1, nxt, 32'd600, PeerSeq);
    first = seen_jobs.size();
    host_send(1, 16'd35, 16'h0400, 16'd978);
    wait_segments(1, first, 1, 300);
    repeat (100) @(posedge clk);
    timer_handback(1, HB_FIN);
    repeat (100) @(posedge clk);
    foreach (events[i]) begin
      evt_handback_b0_t b0;
      b0 = events[i].beats[0];
      if (b0.etype == EVT_HANDBACK && b0.sid == 1)
        fail("HANDBACK before the started record was finished");
    end
    ack(1, nxt + 32'd500, 32'd1000, PeerSeq);
    wait_done(16'd35, ST_OK, 64'd978, 1'b1);
    repeat (50) @(posedge clk);
    expect_message("record finished after FIN", 1, first, 978, 1'b1, 500, nxt, 16'h0400, 64'd101,
                   next);
    // The drain ends only once the peer has acknowledged the whole record
    repeat (100) @(posedge clk);
    foreach (events[i]) begin
      evt_handback_b0_t b0;
      b0 = events[i].beats[0];
      if (b0.etype == EVT_HANDBACK && b0.sid == 1)
        fail("HANDBACK before the record was acknowledged");
    end
    ack(1, nxt + 32'd1000, 32'd1000, PeerSeq);
    repeat (150) @(posedge clk);
    expect_handback(1, HB_FIN, nxt + 32'd1000, 64'd102, 16'd0, 1'b1);
    expect_give(1, 64'd101, 1'b0);
    check_gives("AES-256 session");

    // RST with one of four segments started: the next waits in the session unit
    $display("step: RST with segments waiting for the frame builder");
    install_session(1, MODE_AES128, 16'd500, 32'h4000_0000, 16'd8000, 64'd200, 16'd40, 4'd4);
    stop_in_message("RST after one TLS segment", 1, MODE_AES128, 32'h4000_0000, 64'd200, 16'd41,
                    16'h0600, 16'd1978, 1, HB_RST, 1);
    expect_give(1, 64'd200, 1'b0);
    check_gives("stop with segments waiting");

    // DDR error before the first segment starts: the record is given back
    $display("step: DDR error before the first segment of a record");
    install_session(1, MODE_AES128, 16'd500, 32'h5000_0000, 16'd500, 64'd300, 16'd42, 4'd5);
    stop_in_message("DDR error before a two-segment record", 1, MODE_AES128, 32'h5000_0000, 64'd300,
                    16'd43, 16'h0700, 16'd978, 0, HB_DDR_ERROR, 1);
    expect_give(1, 64'd300, 1'b0);
    check_gives("record given back");
    install_session(1, MODE_AES256, 16'd500, 32'h5800_0000, 16'd8000, 64'd310, 16'd44, 4'd6);
    stop_in_message("RST before a one-segment record", 1, MODE_AES256, 32'h5800_0000, 64'd310,
                    16'd45, 16'h0700, 16'd100, 0, HB_RST, 1);
    expect_give(1, 64'd310, 1'b0);
    check_gives("one-segment record given back");

    // Plain TCP segments are dropped the same way
    $display("step: retry limit with plain segments waiting");
    install_session(1, MODE_TCP, 16'd500, 32'h6000_0000, 16'd8000, 64'd0, 16'd46, 4'd7);
    stop_in_message("retry limit after one plain segment", 1, MODE_TCP, 32'h6000_0000, 64'd0,
                    16'd47, 16'h0800, 16'd1200, 1, HB_RETRIES, 1);

    // RST while the last segment is on the wire: the message completes
    $display("step: RST with the last segment on the wire");
    install_session(1, MODE_AES128, 16'd500, 32'h7000_0000, 16'd8000, 64'd400, 16'd48, 4'd8);
    stop_in_message("RST on the last TLS segment", 1, MODE_AES128, 32'h7000_0000, 64'd400, 16'd49,
                    16'h0900, 16'd978, 2, HB_RST, 0);
    expect_give(1, 64'd400, 1'b0);
    check_gives("record completed on the wire");

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
