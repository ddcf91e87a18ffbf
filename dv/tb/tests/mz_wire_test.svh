// Helpers of the port rule tests

// Takes a beat in a fixed number of cycles out of ten
class mz_rate_hold extends mz_tx_hold;
  int taken_in_ten;
  int count;

  function new(int taken_in_ten);
    this.taken_in_ten = taken_in_ten;
    count = 0;
  endfunction

  function bit hold(int beat);
    count++;
    return (count % 10) >= taken_in_ten;
  endfunction
endclass

virtual class mz_wire_test extends mz_recovery_test;
  string part;
  bit late_acks_on;

  function new(mz_tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("PART=%s", part)) part = "";
    late_acks_on = 1'b0;
  endfunction

  // Acknowledge what the peer holds a random 300 to 400 cycles after it arrived
  task late_acks(int sid, int shortest = 300, int longest = 400);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] values[$];
    longint due[$];
    logic [31:0] seen = peer.rcv_nxt;
    env.peer.suspend_acks(sid, 1'b1);
    late_acks_on = 1'b1;
    fork
      while (late_acks_on) begin
        env.wait_cycles(1);
        if (peer.rcv_nxt != seen) begin
          seen = peer.rcv_nxt;
          values.push_back(seen);
          due.push_back(mz_now() + longint'(env.prng.range(longest, shortest)));
        end
        if (due.size() > 0 && due[0] <= mz_now()) begin
          void'(due.pop_front());
          partial_ack(sid, values.pop_front());
        end
      end
    join_none
  endtask

  task stop_late_acks(int sid);
    late_acks_on = 1'b0;
    env.wait_cycles(2);
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(env.peer.by_sid(sid));
  endtask

  // A message of 60 segments waits until the session's descriptors are all in use, with
  // segment 3 lost. Three duplicate ACKs bring the fast retransmit, then each partial ACK
  // covers one more segment, a random gap of cycles after the one before.
  task recovery_round(mz_session_cfg cfg, int len, int wire_bytes, int gap_min, int gap_max,
                      output logic [15:0] tag);
    int sid = cfg.sid;
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] start = env.model.snd_nxt_of(sid);
    logic [31:0] lost_seq = start + 32'(3 * cfg.mss);
    logic [31:0] ack;
    int quiet = 0;
    env.peer.suspend_acks(sid, 1'b1);
    peer.drop_list.push_back(peer.data_segments + 3);
    send_message(sid, 0, len, sid, tag);

    // Hold the ACKs until the descriptors stop the message
    for (int i = 0; i < 20000 && peer.data_segments < 8; i++) env.wait_cycles(1);
    while (quiet < 300) begin
      env.wait_cycles(1);
      quiet = env.mac_tx.vif.tvalid ? 0 : quiet + 1;
    end
    progress(
        $sformatf(
        "session %0d: %0d segments out, segment 3 at 0x%08x lost", sid, peer.data_segments, lost_seq
        ));
    check(peer.induced.size() > 0 && peer.induced[$] == lost_seq, "segment 3 lost");
    env.keylog.induced(sid, lost_seq);

    // An ACK of the segments before the hole, then three duplicates of it
    env.peer.send_ack(peer);
    repeat (3) begin
      env.wait_cycles(20);
      env.peer.send_dup_ack(peer);
    end
    for (int i = 0; i < 3000 && peer.rcv_nxt == lost_seq; i++) env.wait_cycles(1);
    check(peer.rcv_nxt != lost_seq, "fast retransmit of segment 3");

    // Partial ACKs, one segment each
    for (
        ack = lost_seq + 32'(cfg.mss);
        $signed(ack - (start + 32'(wire_bytes))) <= 0;
        ack += 32'(cfg.mss)
    ) begin
      for (int i = 0; i < 20000 && $signed(peer.rcv_nxt - ack) < 0; i++) env.wait_cycles(1);
      partial_ack(sid, ack);
      env.wait_cycles(int'(env.prng.range(gap_max, gap_min)));
    end
    progress($sformatf("session %0d: partial ACKs up to 0x%08x", sid, ack - 32'(cfg.mss)));
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(peer);
  endtask

  // Template body without patch fields
  task plain_template(int tmpl, int sid, int len, int offset);
    mz_patch_cfg none[$];
    logic [15:0] tag;
    template_load(tmpl, sid, pattern(len, tmpl), none, offset, tag);
    expect_ok(tag, $sformatf("TMPL_LOAD of template %0d", tmpl));
  endtask

  // Ring requests of a session that are open at a cycle or finish after it
  function int ring_open_at(mz_session_cfg cfg, bit reads, longint cycle);
    longint unsigned lo = cfg.ring_base;
    longint unsigned hi = lo + (longint'(1) << cfg.ring_log2);
    return env.ddr.open_at(reads, lo, hi, cycle);
  endfunction

  function int ring_requests(mz_session_cfg cfg, bit reads);
    mz_ddr_burst bursts[$] = reads ? env.ddr.read_log : env.ddr.write_log;
    int count = 0;
    foreach (bursts[i])
    if (bursts[i].addr >= cfg.ring_base &&
        bursts[i].addr < cfg.ring_base + (longint'(1) << cfg.ring_log2))
      count++;
    return count;
  endfunction

  // Fire events of a trigger, in stream order
  function void fire_events(int trg, ref mz_event found[$]);
    found.delete();
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if ((item.etype == mz_pkg::EVT_FIRED || item.etype == mz_pkg::EVT_REFUSED) &&
          int'(item.beats[0][35:24]) == trg)
        found.push_back(item);
    end
  endfunction
endclass
