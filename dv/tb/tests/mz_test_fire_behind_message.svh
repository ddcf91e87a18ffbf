// A fire behind a message that waits for ring room or a descriptor

class mz_test_fire_behind_message extends mz_wire_test;
  localparam bit Formal = mz_pkg::CfgSessions == 4;
  localparam int Sid = Formal ? 2 : 58;
  localparam int Tmpl = Formal ? 2 : 112;
  localparam int Trg = Formal ? 2 : 580;
  localparam logic [31:0] Instr = 32'h00c1_0058;
  // The full build waits for ring room, the formal build for its 4 descriptors
  localparam int MessageLen = Formal ? 1000 : 12000;
  localparam int Mss = Formal ? 100 : 1460;

  function new(mz_tb_env env);
    super.new(env, "fire_behind_message");
    watchdog_cycles = 600000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    mz_frame_q segments;
    mz_frame_q after_message;
    mz_event outcome[$];
    logic [31:0] start;
    logic [31:0] message_end;
    logic [15:0] tag;
    longint last_segment_cycle = -1;
    cfg.mss = Mss;
    cfg.peer_wscale = 4;
    cfg.peer_wnd = 16'hffff;
    cfg.cwnd_floor = 255;
    if (!Formal) cfg.ring_log2 = 12;
    log_plain(cfg);
    open_session(cfg);
    plain_template(Tmpl, Sid, 30, 768);
    arm_ok(Trg, Tmpl, Instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    write_reg(12'h048, 32'd60000);
    peer = env.peer.by_sid(Sid);
    start = env.model.snd_nxt_of(Sid);
    message_end = start + 32'(MessageLen);

    // The DESC or FIRED outcome of the formal build depends on when an ACK frees a
    // descriptor, so the event decides it there
    if (Formal) env.model.open_outcomes = 1'b1;

    progress($sformatf(
             "HOST_SEND of %0d bytes, mss %0d, ACKs 300 to 400 cycles late", MessageLen, Mss));
    late_acks(Sid);
    send_message(Sid, 0, MessageLen, 1, tag);
    for (int i = 0; i < 20000 && session_frames(Sid, 1'b1).size() < 2; i++) env.wait_cycles(1);
    env.wait_cycles(30);
    check(peer.rcv_nxt != message_end, "the message still runs at the tick");
    progress("tick 30 cycles after the second segment");
    send_tick(make_tick(Instr, 64'd1));
    expect_ok(tag, "HOST_SEND");
    for (int i = 0; i < 20000 && outcome.size() == 0; i++) begin
      env.wait_cycles(1);
      fire_events(Trg, outcome);
    end
    stop_late_acks(Sid);
    drain();

    // The fire waited behind the message and was not refused for the window
    fire_events(Trg, outcome);
    segments = frames_at(Sid, message_end - 32'((MessageLen - 1) % Mss + 1));
    if (segments.size() > 0) last_segment_cycle = segments[0].first_valid_cycle;
    check(refusals_of(Trg, mz_pkg::RSN_PEER_WINDOW) == 0, $sformatf(
          "no PEER_WINDOW refusal with a peer window of %0d bytes",
          longint'(cfg.peer_wnd) << cfg.peer_wscale
          ));
    check(outcome.size() == 1, $sformatf("one outcome of trigger %0d, saw %0d", Trg, outcome.size()
          ));
    if (outcome.size() > 0)
      check(last_segment_cycle >= 0 && outcome[0].cycle > last_segment_cycle, $sformatf(
            "the outcome (cycle %0d) follows the last segment of the message (cycle %0d)",
            outcome[0].cycle,
            last_segment_cycle
            ));
    if (!Formal) begin
      after_message = frames_at(Sid, message_end);
      check(fires_of(Trg) == 1 && after_message.size() == 1, "the fire left after the message");
    end
    check_capture();
  endtask
endclass
