// Fires held behind one session's message leave the other sessions' fires free

class mz_test_fire_pool_sessions extends mz_wire_test;
  localparam bit Formal = mz_pkg::CfgSessions == 4;
  localparam int SidA = Formal ? 0 : 56;
  localparam int SidB = Formal ? 1 : 57;
  localparam int TmplA = Formal ? 0 : 110;
  localparam int TmplB = Formal ? 1 : 111;
  // Triggers of A on one instrument, and ticks on it, for more hits of A than its 4 places
  localparam int TriggersA = Formal ? 3 : 5;
  localparam int TicksA = Formal ? 3 : 2;
  localparam int FirstTrg = Formal ? 0 : 560;
  localparam logic [31:0] InstrA = 32'h00c1_0056;
  localparam logic [31:0] InstrB = 32'h00c1_0057;
  localparam int MessageLen = 1008;
  // Tick to wire on an idle port, and a fire's start after the frame on the wire
  localparam int TickToWire = 12;
  localparam int AfterFrame = 3;

  function new(mz_tb_env env);
    super.new(env, "fire_pool_sessions");
    watchdog_cycles = 600000;
  endfunction

  // Bound on the first cycle of B's fire frame: the end of the frame on the wire 12 cycles
  // after the tick, or the tick to wire on an idle port
  function longint start_bound(mz_tick hit, mz_frame fire_frame, output mz_frame ahead);
    longint ready = hit.last_beat_cycle + TickToWire;
    ahead = null;
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame == fire_frame) continue;
      if (frame.first_valid_cycle < ready && frame.last_beat_cycle + 1 >= ready) ahead = frame;
    end
    return (ahead != null) ? ahead.last_beat_cycle + AfterFrame : ready;
  endfunction

  task round(int index, int segments_before);
    mz_peer_session peer = env.peer.by_sid(SidA);
    logic [31:0] start = env.model.snd_nxt_of(SidA);
    int fires_b = fires_of(FirstTrg + TriggersA);
    mz_tick hit_b = make_tick(InstrB, 64'd1);
    mz_frame_q frames_b;
    mz_frame fire_frame;
    mz_frame ahead;
    logic [15:0] tag;
    longint bound;

    progress($sformatf("round %0d: HOST_SEND of %0d bytes on session %0d", index, MessageLen, SidA
             ));
    send_message(SidA, 0, MessageLen, index, tag);
    for (int i = 0; i < 20000 && peer.rcv_nxt - start < 32'(128 * segments_before); i++)
      env.wait_cycles(1);
    progress($sformatf("round %0d: %0d segments out, ticks on A then B", index, segments_before));
    repeat (TicksA) send_tick(make_tick(InstrA, 64'd1));
    send_tick(hit_b);
    expect_ok(tag, "HOST_SEND");
    wait_events(mz_pkg::EVT_FIRED, count_events(mz_pkg::EVT_FIRED) + 1, 6000);
    drain();

    // B's fire starts when the frame on the wire ends
    frames_b = session_frames(SidB, 1'b1, hit_b.last_beat_cycle);
    check(fires_of(FirstTrg + TriggersA) == fires_b + 1 && frames_b.size() > 0, $sformatf(
          "round %0d: session %0d fired", index, SidB));
    if (frames_b.size() == 0) return;
    fire_frame = frames_b[0];
    bound = start_bound(hit_b, fire_frame, ahead);
    progress($sformatf(
             "round %0d: fire of session %0d starts %0d cycles after its tick, bound %0d (%s)",
             index,
             SidB,
             fire_frame.first_valid_cycle - hit_b.last_beat_cycle,
             bound - hit_b.last_beat_cycle,
             (ahead == null) ? "idle port" : $sformatf(
                 "frame %0d on the wire", ahead.index
             )
             ));
    check(fire_frame.first_valid_cycle <= bound, $sformatf(
          "round %0d: fire of session %0d starts at cycle %0d, bound %0d",
          index,
          SidB,
          fire_frame.first_valid_cycle,
          bound
          ));
  endtask

  task body();
    mz_session_cfg a = new(SidA);
    mz_session_cfg b = new(SidB);
    mz_rate_hold   slow_mac = new(3);
    a.mss = 128;
    b.mss = 128;
    log_plain(a);
    log_plain(b);
    open_session(a);
    open_session(b);
    plain_template(TmplA, SidA, 30, 256);
    plain_template(TmplB, SidB, 30, 512);
    for (int i = 0; i < TriggersA; i++)
      arm_ok(FirstTrg + i, TmplA, InstrA, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(FirstTrg + TriggersA, TmplB, InstrB, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
           mz_pkg::COND_ANY);

    // With 4 descriptors a held fire meets the DESC check as an ACK frees one or not, so the
    // events decide the outcomes of the formal build
    if (Formal) env.model.open_outcomes = 1'b1;

    // The MAC takes 3 beats in 10
    env.mac_tx.pace_enable = 1'b0;
    env.mac_tx.hold_policy = slow_mac;
    for (int index = 0; index < 4; index++) round(index, 4 + index);
    env.mac_tx.hold_policy = null;
    drain();
    check_capture();
  endtask
endclass
