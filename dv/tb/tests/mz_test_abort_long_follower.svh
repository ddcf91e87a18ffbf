// Short fire behind an aborted fire of a long template

class mz_test_abort_long_follower extends mz_race_test;
  localparam int LongSid = 0;
  localparam int ShortSid = 1;
  localparam int LongTrg = 50;
  localparam int ShortTrg = 51;
  localparam int LongBody = 256;
  localparam logic [31:0] Instr = 32'h00ab0050;

  function new(mz_tb_env env);
    super.new(env, "abort_long_follower");
  endfunction

  task body();
    mz_session_cfg long_cfg = new(LongSid);
    mz_session_cfg short_cfg = new(ShortSid);
    mz_patch_cfg patches[$];
    mz_bytes_t short_body = {8'h41};
    mz_frame_q long_frames;
    logic [15:0] tag;
    longint start;

    // Shut window on the long session, so its speculative frame is refused
    long_cfg.peer_wscale = 0;
    long_cfg.peer_wnd = 16'd100;
    log_plain(long_cfg);
    log_plain(short_cfg);
    open_session(long_cfg);
    open_session(short_cfg);
    load_order(LongSid, LongSid, LongBody);
    template_load(ShortSid, ShortSid, short_body, patches, 256 * ShortSid, tag);
    expect_ok(tag, "TMPL_LOAD of a one-byte template");

    // Arm the long fire first, so that it goes ahead of the short one
    arm_ok(LongTrg, LongSid, Instr, 64'd100, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_GE);
    arm_ok(ShortTrg, ShortSid, Instr, 64'd100, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_GE);

    progress("tick hitting the long and the short fire");
    start = mz_now();
    send_tick(make_tick(Instr, 64'd250, 1'b0));
    wait_events(mz_pkg::EVT_REFUSED, 1, 2000);
    wait_events(mz_pkg::EVT_FIRED, 1, 2000);
    env.wait_cycles(200);
    settle_refused_frame(LongSid, start);
    settle_short_aborts(LongSid);
    env.scoreboard.flush();

    long_frames = frames_since(LongSid, start);
    progress($sformatf(
             "long fire: %0d frames, the first %0d bytes",
             long_frames.size(),
             (long_frames.size() > 0) ? long_frames[0].size() : 0
             ));
    check(refusals_of(LongTrg, mz_pkg::RSN_PEER_WINDOW) == 1,
          "the long fire is refused with PEER_WINDOW");
    check(fires_of(ShortTrg) == 1, "the short fire behind it is FIRED");
    check(frames_of(ShortTrg) == 1, "the short fire's frame leaves whole");
    drain();
    check_capture();
  endtask
endclass
