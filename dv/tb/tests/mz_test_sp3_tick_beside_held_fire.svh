// Tick on an idle session beside a fire held behind a message

class mz_test_sp3_tick_beside_held_fire extends mz_tls_send_test;
  localparam int HeldSid = 34;
  localparam int HeldTmpl = 146;
  localparam int HeldTrg = 1330;
  localparam logic [31:0] HeldInstr = 32'h00e40000;
  localparam int Segment = 1000;
  // A 4 KiB ring takes four 1,000-byte segments, so the fifth waits for an ACK
  localparam int Sent = 4 * Segment;
  localparam int MessageLen = 6000;
  // Interface guide, tick-to-wire target on an idle port
  localparam int TickToWire = 12;

  function new(mz_tb_env env);
    super.new(env, "sp3_tick_beside_held_fire");
    watchdog_cycles = 400000;
  endfunction

  task round(int sid, int trg, logic [31:0] instr, int offset, string label, ref longint worst);
    mz_peer_session peer = env.peer.by_sid(HeldSid);
    logic [31:0] start = env.model.snd_nxt_of(HeldSid);
    logic [15:0] tag;
    mz_tick held_hit = make_tick(HeldInstr, 64'd1);
    mz_tick hit = make_tick(instr, 64'd1);
    int held_fired = fires_of(HeldTrg);
    longint latency;
    bit ok;

    // Message of the held session stops at the ring limit with ACKs held
    progress($sformatf(
             "%s: message of %0d bytes on session %0d with ACKs held", label, MessageLen, HeldSid));
    env.peer.suspend_acks(HeldSid, 1'b1);
    write_buffer(offset, pattern(MessageLen, offset / 256));
    host_send(HeldSid, offset, MessageLen, 1'b0, tag);
    for (int i = 0; i < 6000 && peer.rcv_nxt != start + 32'(Sent); i++) env.wait_cycles(1);
    env.wait_cycles(150);
    check(peer.rcv_nxt == start + 32'(Sent), $sformatf(
          "%s: the peer holds %0d bytes of the message, expected %0d",
          label,
          peer.rcv_nxt - start,
          Sent
          ));
    check(env.mac_tx.current == null, $sformatf("%s: the port is idle", label));

    // A fire of the held session waits behind its message
    progress($sformatf("%s: fire of session %0d behind its message", label, HeldSid));
    send_tick(held_hit);
    env.wait_cycles(60);

    progress($sformatf("%s: tick on idle session %0d", label, sid));
    send_tick(hit);
    env.wait_cycles(300);
    latency = latency_since(hit, sid);
    check(latency >= 0, $sformatf("%s: session %0d sent a frame", label, sid));
    progress($sformatf("%s: tick to wire %0d cycles", label, latency));
    if (latency > worst) worst = latency;
    check(latency >= 0 && latency <= TickToWire, $sformatf(
          "%s: tick to wire %0d cycles, limit %0d", label, latency, TickToWire));
    check(peer.rcv_nxt == start + 32'(Sent), $sformatf(
          "%s: the message was still held when the tick came", label));
    check(fires_of(HeldTrg) == held_fired, $sformatf(
          "%s: the held fire had not left before the ACK", label));

    // Free the ring; the message ends and the held fire, if the model keeps it, follows
    progress($sformatf("%s: ACKs released", label));
    env.peer.suspend_acks(HeldSid, 1'b0);
    env.peer.send_ack(peer);
    send_done(tag, $sformatf("%s: HOST_SEND", label), ok);
    drain();
  endtask

  task body();
    mz_session_cfg held = new(HeldSid);
    mz_session_cfg tls = new(35);
    mz_session_cfg plain = new(36);
    longint worst_tls = -1;
    longint worst_plain = -1;
    held.mss = Segment;
    held.ts_on = 1'b1;
    held.peer_wscale = 0;
    held.peer_wnd = 16'hffff;
    held.ring_log2 = 12;
    log_plain(held);
    open_session(held);
    tls.ts_on   = 1'b1;
    tls.rec_seq = 0;
    tls_session(tls, 5);
    open_session(tls);
    plain.ts_on = 1'b1;
    log_plain(plain);
    open_session(plain);
    load_order(HeldTmpl, HeldSid, 120);
    load_order(147, 35, 120);
    load_order(148, 36, 120);
    arm_ok(HeldTrg, HeldTmpl, HeldInstr, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1331, 147, 32'h00e50000, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1332, 148, 32'h00e60000, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    round(35, 1331, 32'h00e50000, 16384, "TLS", worst_tls);
    round(36, 1332, 32'h00e60000, 24576, "plain", worst_plain);
    round(35, 1331, 32'h00e50000, 32768, "TLS again", worst_tls);
    round(36, 1332, 32'h00e60000, 40960, "plain again", worst_plain);
    if (worst_tls >= 0)
      $display("FIGURE sp3_tls_tick_to_wire_cycles %0d cycles limit %0d", worst_tls, TickToWire);
    if (worst_plain >= 0)
      $display(
          "FIGURE sp3_plain_tick_to_wire_cycles %0d cycles limit %0d", worst_plain, TickToWire
      );
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
