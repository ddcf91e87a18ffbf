// Resend of a segment acknowledged before or during its read

class mz_ddr_request;
  longint cycle;
  longint unsigned addr;
  int beats;
  // Cycle of the last read beat, for reads
  longint done_cycle;
endclass

class mz_test_pm1_resend_acked extends mz_race_test;
  localparam int TickCycles = 100;
  localparam int Body = 200;
  localparam int RingLog2 = 12;
  mz_ddr_request writes[$];
  mz_ddr_request reads [$];

  function new(mz_tb_env env);
    super.new(env, "pm1_resend_acked");
    watchdog_cycles = 600000;
  endfunction

  // Note every DDR request, and when each read completes
  task watch_ddr();
    virtual mz_tb_axi_ddr_if vif = env.ddr.vif;
    int read_done = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        mz_ddr_request item = new();
        item.cycle = mz_now();
        item.addr  = vif.awaddr;
        item.beats = int'(vif.awlen) + 1;
        writes.push_back(item);
      end
      if (vif.arvalid && vif.arready) begin
        mz_ddr_request item = new();
        item.cycle = mz_now();
        item.addr = vif.araddr;
        item.beats = int'(vif.arlen) + 1;
        item.done_cycle = -1;
        reads.push_back(item);
      end
      if (vif.rvalid && vif.rready && vif.rlast && read_done < reads.size()) begin
        reads[read_done].done_cycle = mz_now();
        read_done++;
      end
    end
  endtask

  // Whole ring lines of a segment as DDR address ranges
  function void segment_lines(int sid, logic [31:0] seq, int len, output longint unsigned lo[2],
                              output longint unsigned hi[2]);
    longint unsigned base = longint'(env.model.sessions[sid].ring_base);
    longint unsigned size = longint'(1) << RingLog2;
    longint unsigned first = (longint'(seq) + 15) / 16 * 16;
    longint unsigned last = (longint'(seq) + longint'(len)) / 16 * 16;
    longint unsigned start = first % size;
    longint unsigned count = (last > first) ? last - first : 0;
    lo[0] = base + start;
    hi[0] = base + ((start + count > size) ? size : start + count);
    lo[1] = base;
    hi[1] = base + ((start + count > size) ? start + count - size : 0);
  endfunction

  function bit touches(mz_ddr_request item, longint unsigned lo[2], longint unsigned hi[2]);
    longint unsigned first = item.addr;
    longint unsigned last = item.addr + 16 * longint'(item.beats);
    for (int i = 0; i < 2; i++) if (first < hi[i] && last > lo[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Fire one segment with the peer silent; returns its sequence number
  task fire_unacked(int sid, int trg, logic [31:0] instr, output logic [31:0] seq);
    int fired = count_events(mz_pkg::EVT_FIRED);
    env.peer.suspend_acks(sid, 1'b1);
    seq = env.model.snd_nxt_of(sid);
    send_tick(make_tick(instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, fired + 1, 2000);
  endtask

  // The ACK comes before the read can start, because the write response is held
  task before_read(int sid);
    logic [31:0] seq;
    longint unsigned lo[2];
    longint unsigned hi[2];
    longint acked;
    int responses;
    int reads_before = reads.size();
    progress("write response held past the timeout, then the segment is acknowledged");
    env.ddr.write_latency_min = 6000;
    env.ddr.write_latency_max = 6000;
    fire_unacked(sid, 3500, 32'h00a10035, seq);
    for (int i = 0; i < 2000 && env.ddr.write_resp_queue.size() == 0; i++) env.wait_cycles(1);
    responses = env.ddr.write_bursts_done;
    env.ddr.write_latency_min = 10;
    env.ddr.write_latency_max = 30;
    segment_lines(sid, seq, wire_len(Body), lo, hi);

    // The timeout passes while the write is open
    env.wait_cycles(3000);
    for (int i = reads_before; i < reads.size(); i++)
      check(!touches(reads[i], lo, hi), $sformatf(
            "read at 0x%010x issued before the write response", reads[i].addr));
    check(env.ddr.write_bursts_done == responses, "the write response is still held");
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(env.peer.by_sid(sid));
    acked = mz_now();
    for (int i = 0; i < 8000 && env.ddr.write_bursts_done == responses; i++) env.wait_cycles(1);
    env.wait_cycles(200);

    // Fill the ring past the segment's place
    for (int i = 0; i < 5; i++) begin
      logic [15:0] tag;
      send_message(sid, 8192 + 1024 * i, 1000, i + 1, tag);
      expect_ok(tag, $sformatf("HOST_SEND %0d over the acknowledged segment", i));
    end
    wait_acked(sid);
    check(frames_at(sid, seq, acked).size() == 0, $sformatf("no resend of 0x%08x after its ACK", seq
          ));
    for (int i = reads_before; i < reads.size(); i++)
      check(reads[i].cycle < acked || !touches(reads[i], lo, hi), $sformatf(
            "read at 0x%010x for an acknowledged segment", reads[i].addr));
  endtask

  // The ACK comes while the resend read is outstanding, and new sends follow at once
  task during_read(int sid, int trg, logic [31:0] instr, int latency);
    logic [31:0] seq;
    longint unsigned lo[2];
    longint unsigned hi[2];
    mz_ddr_request resend_read;
    longint acked;
    logic [15:0] tags[4];
    int reads_before = reads.size();
    progress($sformatf(
             "segment acknowledged while its resend read is out, read latency %0d", latency));
    fire_unacked(sid, trg, instr, seq);
    segment_lines(sid, seq, wire_len(Body), lo, hi);
    env.ddr.read_latency_script = {latency};
    for (int i = 0; i < 20000 && resend_read == null; i++) begin
      env.wait_cycles(1);
      for (int j = reads_before; j < reads.size(); j++)
      if (resend_read == null && touches(reads[j], lo, hi)) resend_read = reads[j];
    end
    check(resend_read != null, "the timeout reads the segment back");
    if (resend_read == null) return;
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(env.peer.by_sid(sid));
    acked = mz_now();
    for (int i = 0; i < 4; i++) send_message(sid, 8192 + 1280 * i, 1200, 10 + i, tags[i]);
    foreach (tags[i]) expect_ok(tags[i], $sformatf("HOST_SEND %0d behind the resend read", i));
    wait_acked(sid);
    progress($sformatf(
             "read issued at %0d, done at %0d, ACK at %0d",
             resend_read.cycle,
             resend_read.done_cycle,
             acked
             ));

    // The read's ring lines stay allocated until its data is back
    foreach (writes[i]) begin
      if (writes[i].cycle > acked && touches(writes[i], lo, hi))
        check(resend_read.done_cycle >= 0 && writes[i].cycle > resend_read.done_cycle, $sformatf(
              "write at 0x%010x in cycle %0d over a resend read done in cycle %0d",
              writes[i].addr,
              writes[i].cycle,
              resend_read.done_cycle
              ));
    end
    begin
      mz_frame_q frames = session_frames(sid, 1'b1, acked);
      foreach (frames[i]) begin
        mz_segment segment = mz_parse_frame(frames[i].data);
        if ($signed(segment.seq + 32'(segment.payload.size()) - (seq + 32'd4096)) > 0)
          check(frames[i].first_valid_cycle > resend_read.done_cycle, $sformatf(
                "frame at 0x%08x reuses the ring before the read returned", segment.seq));
      end
    end
  endtask

  task body();
    mz_session_cfg early = new(35);
    mz_session_cfg late = new(39);
    fork
      watch_ddr();
    join_none
    write_reg(12'h020, TickCycles);
    write_reg(12'h028, 10);
    write_reg(12'h02c, 1000);
    write_reg(12'h024, 20);
    early.ring_log2 = RingLog2;
    session_mode(early, 5);
    open_session(early);
    late.ring_log2 = RingLog2;
    session_mode(late, 6);
    open_session(late);
    load_order(35, 35, Body);
    load_order(39, 39, Body);
    arm_ok(3500, 35, 32'h00a10035, 64'd0, 4, mz_pkg::SPEC_NONE, 1'b1, mz_pkg::COND_ANY);
    arm_ok(3900, 39, 32'h00a10039, 64'd0, 4, mz_pkg::SPEC_NONE, 1'b1, mz_pkg::COND_ANY);

    before_read(35);
    during_read(39, 3900, 32'h00a10039, 160);
    during_read(39, 3900, 32'h00a10039, 1500);
    check(env.ddr.hazard_errors == 0, "no read overlapped an open write");
    progress($sformatf("%0d resends seen", env.scoreboard.resends));
    drain();
    check_capture();
    if (tls_mode) check_records(1'b0);
  endtask
endclass
