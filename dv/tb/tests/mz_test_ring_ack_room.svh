// Fire at the ring limit just after an ACK that frees many segments

class mz_test_ring_ack_room extends mz_recovery_test;
  localparam int Sid = 40;
  localparam int Tmpl = 140;
  localparam int Trg = 1900;
  localparam logic [31:0] Instr = 32'h00e7_0000;
  localparam int Payload = 200;
  localparam int Filled = 20;
  localparam int Acked = 18;
  // Ring release bound of the specification, from the ACK's last beat to the tick's
  localparam int ReleaseCycles = 8;

  function new(mz_tb_env env);
    super.new(env, "ring_ack_room");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    mz_frame ack;
    mz_tick hit;
    logic [31:0] start;
    longint gap;
    cfg.mss = 1000;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'hffff;
    cfg.ring_log2 = 12;
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    load_order(Tmpl, Sid, Payload);
    arm_ok(Trg, Tmpl, Instr, 64'd0, Filled + 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Fill the 4 KiB ring with unacknowledged fires
    progress($sformatf("%0d fires of %0d bytes into a 4 KiB ring with ACKs held", Filled, Payload));
    env.peer.suspend_acks(Sid, 1'b1);
    start = env.model.snd_nxt_of(Sid);
    for (int i = 0; i < Filled; i++) begin
      tick(Instr, 1'b1, 64'd1);
      wait_events(mz_pkg::EVT_FIRED, i + 1, 2000);
    end
    for (int i = 0; i < 2000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++) env.wait_cycles(1);
    check(peer.rcv_nxt == start + 32'(Filled * Payload), "the peer holds every fire");

    // The ring is full: the next fire is refused for the ring
    tick(Instr, 1'b1, 64'd1);
    for (int i = 0; i < 2000 && refusals_of(Trg, mz_pkg::RSN_RING) == 0; i++) env.wait_cycles(1);
    check(refusals_of(Trg, mz_pkg::RSN_RING) == 1,
          "a fire past the ring limit is refused with RING");

    // One ACK frees all but the last two segments, and a tick follows it closely
    progress($sformatf("ACK of %0d segments, tick %0d cycles after it", Acked, ReleaseCycles));
    partial_ack(Sid, start + 32'(Acked * Payload));
    ack = null;
    for (int i = 0; i < 2000 && ack == null; i++) begin
      env.wait_cycles(1);
      ack = peer_ack_of(Sid, start + 32'(Acked * Payload));
    end
    check(ack != null, "the ACK reached the engine");
    if (ack == null) return;
    hit = make_tick(Instr, 64'd1);
    while (mz_now() < ack.last_beat_cycle + ReleaseCycles - 2) env.wait_cycles(1);
    send_tick(hit);
    for (int i = 0; i < 200 && hit.last_beat_cycle < 0; i++) env.wait_cycles(1);
    gap = hit.last_beat_cycle - ack.last_beat_cycle;
    progress($sformatf("tick's last beat %0d cycles after the ACK's", gap));
    check(gap <= ReleaseCycles, $sformatf(
          "tick %0d cycles after the ACK, at most %0d", gap, ReleaseCycles));
    wait_events(mz_pkg::EVT_FIRED, Filled + 1, 2000);
    check(refusals_of(Trg) == 1, "the fire after the ACK is not refused");
    $display("FIGURE ring_release_cycles %0d cycles limit %0d", gap, ReleaseCycles);

    env.peer.suspend_acks(Sid, 1'b0);
    env.peer.send_ack(peer);
    drain();
    check_capture();
  endtask
endclass
