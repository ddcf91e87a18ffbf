// Host sends between ARM and fire on TLS sessions

class mz_test_hs_between_arm_fire extends mz_tls_send_test;
  // Generated session 36 is AES-128 and 37 AES-256
  localparam int SidA = 36;
  localparam int SidB = 37;
  localparam int Body = 200;
  localparam int FireLen = Body + 22;
  localparam int TmplA = 36;
  localparam int TmplB = 37;
  localparam int TmplLate = 38;
  localparam int TrgA = 3600;
  localparam int TrgBothA = 3601;
  localparam int TrgLate = 3602;
  localparam int TrgB = 3700;
  localparam int TrgBothB = 3701;
  localparam logic [31:0] InstrA = 32'h00b60024;
  localparam logic [31:0] InstrB = 32'h00b60025;
  localparam logic [31:0] InstrLate = 32'h00b60026;
  localparam logic [31:0] InstrBoth = 32'h00b600ff;
  localparam int OffsetA = 40960;
  localparam int OffsetB = 49152;
  localparam int WindowA = 8000;

  function new(mz_tb_env env);
    super.new(env, "hs_between_arm_fire");
    watchdog_cycles = 600000;
  endfunction

  // A fire reported FIRED on an expected record
  function void check_fired(mz_event outcome, longint unsigned record, string what);
    check(outcome != null && outcome.etype == mz_pkg::EVT_FIRED, $sformatf("%s: FIRED", what));
    if (outcome != null && outcome.etype == mz_pkg::EVT_FIRED)
      check(record_of(outcome) == record, $sformatf(
            "%s: record %0d, expected %0d", what, record_of(outcome), record));
  endfunction

  // ARM, a HOST_SEND, then the hit: the fire takes the record after the message's
  task send_then_fire(int sid, int trg, int tmpl, logic [31:0] instr, int offset, output bit ok);
    logic [15:0] tag;
    longint unsigned record;
    mz_event outcome;
    arm_ok(trg, tmpl, instr, 64'd0, 20, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    record = env.model.sessions[sid].rec_seq;
    progress($sformatf("session %0d: ARM, HOST_SEND on record %0d, then the hit", sid, record));
    send_message(sid, offset, 600, sid, tag);
    send_done(tag, $sformatf("HOST_SEND on session %0d between ARM and fire", sid), ok);
    if (!ok) return;
    fire_once(instr, trg, outcome);
    check_fired(outcome, record + 1, $sformatf("session %0d fire after the message", sid));
  endtask

  task body();
    mz_session_cfg cfg_a = new(SidA);
    mz_session_cfg cfg_b = new(SidB);
    mz_peer_session peer_a;
    logic [15:0] tag_a;
    logic [15:0] tag_b;
    logic [15:0] tags[2];
    logic [31:0] message_seq;
    longint unsigned record;
    mz_event outcome;
    mz_event outcome_b;
    mz_frame frame;
    bit ok;

    cfg_a.mss = 1448;
    cfg_a.peer_wscale = 0;
    cfg_a.peer_wnd = 16'(WindowA);
    cfg_a.ts_on = 1'b1;
    open_tls(cfg_a, SidA, 2);
    cfg_b.mss = 1448;
    cfg_b.vlan_on = 1'b1;
    open_tls(cfg_b, SidB, 5);
    peer_a = env.peer.by_sid(SidA);
    load_order(TmplA, SidA, Body);
    load_order(TmplB, SidB, Body - 24);
    load_order(TmplLate, SidA, Body + 40);

    // Host sends between ARM and fire on both sessions
    send_then_fire(SidA, TrgA, TmplA, InstrA, OffsetA, ok);
    if (!ok) return;
    send_then_fire(SidB, TrgB, TmplB, InstrB, OffsetB, ok);
    if (!ok) return;

    // A hit during a started three-segment message waits behind it
    progress("hit during a started three-segment record");
    record = env.model.sessions[SidA].rec_seq;
    message_seq = env.model.snd_nxt_of(SidA);
    send_message(SidA, OffsetA, 3000, 3, tag_a);
    wait_frame_at(SidA, message_seq, -1, frame);
    check(frame != null, "the first segment of the record left");
    fire_once(InstrA, TrgA, outcome);
    check_fired(outcome, record + 1, "fire behind a started record");
    if (outcome != null && outcome.etype == mz_pkg::EVT_FIRED)
      check(seq_of(outcome) == message_seq + 32'd3022, $sformatf(
            "fire behind the record at 0x%08x, seen 0x%08x", message_seq + 32'd3022, seq_of(outcome)
            ));
    send_done(tag_a, "three-segment HOST_SEND", ok);

    // A template armed before two records is built for records that both messages take
    progress("ARM, two HOST_SENDs, then the hit on the record two after the ARM");
    arm_ok(TrgLate, TmplLate, InstrLate, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    record = env.model.sessions[SidA].rec_seq;
    send_message(SidA, OffsetA, 300, 4, tags[0]);
    send_message(SidA, OffsetA + 512, 500, 5, tags[1]);
    foreach (tags[i]) send_done(tags[i], $sformatf("HOST_SEND %0d after the ARM", i), ok);
    fire_once(InstrLate, TrgLate, outcome);
    check_fired(outcome, record + 2, "fire after two records");

    // Fires go ahead of a message that waits for the window, on this session and the other
    progress("fires ahead of a message held by the window, and behind a started one");
    arm_ok(TrgBothA, TmplA, InstrBoth, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(TrgBothB, TmplB, InstrBoth, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.peer.set_window(SidA, 2000);
    wait_rx_idle();
    env.peer.suspend_acks(SidA, 1'b1);
    fire_once(InstrA, TrgA, outcome);
    check_fired(outcome, env.model.sessions[SidA].rec_seq - 1, "fire with ACKs held");
    record = env.model.sessions[SidA].rec_seq;
    send_message(SidA, OffsetA, 3000, 6, tag_a);
    env.wait_cycles(400);
    check(env.model.waiting[SidA].size() == 1, "the model holds the message back");
    fire_once(InstrA, TrgA, outcome);
    check_fired(outcome, record, "fire ahead of the held message");
    message_seq = env.model.snd_nxt_of(SidB);
    send_message(SidB, OffsetB, 6000, 7, tag_b);
    wait_frame_at(SidB, message_seq, -1, frame);
    check(frame != null, "the first segment of the other session's record left");
    begin
      longint start = mz_now();
      longint unsigned record_b = env.model.sessions[SidB].rec_seq;
      send_tick(make_tick(InstrBoth, 64'd1));
      wait_outcome(TrgBothA, start, outcome);
      wait_outcome(TrgBothB, start, outcome_b);
      check_fired(outcome, record + 1, "second fire ahead of the held message");
      check_fired(outcome_b, record_b, "fire behind the other session's started record");
      if (outcome_b != null && outcome_b.etype == mz_pkg::EVT_FIRED)
        check(seq_of(outcome_b) == message_seq + 32'd6022, "fire after the 6,022-byte record");
    end
    check(done_of(tag_a) == null, "the held message has not completed");
    env.peer.suspend_acks(SidA, 1'b0);
    env.peer.set_window(SidA, WindowA);
    send_done(tag_a, "held HOST_SEND", ok);
    send_done(tag_b, "6,000-byte HOST_SEND", ok);
    fire_once(InstrA, TrgA, outcome);
    check_fired(outcome, record + 3, "fire after the held record");

    // A fire refused ahead of a held message leaves its record to the message
    progress("a refused fire ahead of a held message takes no record");
    wait_rx_idle();
    env.peer.set_window(SidA, 600);
    wait_rx_idle();
    env.peer.suspend_acks(SidA, 1'b1);
    fire_once(InstrA, TrgA, outcome);
    record = env.model.sessions[SidA].rec_seq;
    check_fired(outcome, record - 1, "first fire in the small window");
    send_message(SidA, OffsetA, 1000, 8, tag_a);
    env.wait_cycles(400);
    fire_once(InstrA, TrgA, outcome);
    check_fired(outcome, record, "fire within the small window");
    fire_once(InstrA, TrgA, outcome);
    check(
        outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
              outcome.beats[0][39:36] == mz_pkg::RSN_PEER_WINDOW,
        "the third fire is refused with PEER_WINDOW");
    env.peer.suspend_acks(SidA, 1'b0);
    env.peer.set_window(SidA, WindowA);
    send_done(tag_a, "HOST_SEND behind the refused fire", ok);
    fire_once(InstrA, TrgA, outcome);
    check_fired(outcome, record + 2, "fire after the record the refused fire left");

    wait_rx_idle();
    check_stream(SidA, "session A");
    check_stream(SidB, "session B");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
