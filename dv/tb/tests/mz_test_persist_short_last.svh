// Short last segment under a window below one segment, and persist only for a waiting segment

class mz_test_persist_short_last extends mz_recovery_test;
  localparam int Sid = 33;
  localparam int TickCycles = 100;
  localparam int Persist = 20;
  localparam int RtoMax = 160;
  localparam int Mss = 1000;
  localparam int Window = 600;
  localparam int Message = 1400;
  localparam int Waiting = 500;
  localparam int Quiet = 4 * Persist;
  // A visit starts the timer within one tick, and a frame can wait one more behind others
  localparam int Slack = 2 * TickCycles + 100;

  function new(mz_tb_env env);
    super.new(env, "persist_short_last");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] tag;
    mz_event done;
    mz_frame_q frames;
    mz_frame_q probes;
    mz_frame ack;
    logic [31:0] start;
    longint closed;
    longint queued;
    set_timers(TickCycles, 100, 50, RtoMax, 8);
    write_reg(12'h044, Persist);
    cfg.mss = Mss;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(Mss);
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);

    // A whole first segment, then a 400-byte last segment into a 600-byte window
    progress($sformatf("message of %0d bytes, window %0d after the first segment", Message, Window
             ));
    peer.window_bytes = Window;
    env.model.piece_limit[Sid] = Window;
    start = env.model.snd_nxt_of(Sid);
    send_message(Sid, 0, Message, 7, tag);
    wait_done(tag, done, 20000);
    check(done != null && done.beats[0][47:40] == 8'h00, "the message completes");
    for (int i = 0; i < 5000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++) env.wait_cycles(1);
    check(peer.stream == pattern(Message, 7), "the peer holds the message");
    frames = session_frames(Sid, 1'b1);
    check(frames.size() == 2, $sformatf("2 data frames, saw %0d", frames.size()));
    ack = peer_ack_of(Sid, start + 32'(Mss));
    if (frames.size() == 2 && ack != null) begin
      mz_segment segment = mz_parse_frame(frames[1].data);
      longint gap = frames[1].first_valid_cycle - ack.last_beat_cycle;
      progress($sformatf(
               "last segment of %0d bytes %0d cycles after the ACK", segment.payload.size(), gap));
      check(segment.payload.size() == Message - Mss, $sformatf(
            "last segment of %0d bytes, expected %0d", segment.payload.size(), Message - Mss));
      check(gap <= Slack, $sformatf(
            "the last segment that fits waited %0d cycles, at most %0d", gap, Slack));
    end else check(1'b0, "the first segment was acknowledged");

    // Nothing waits, so a shut window starts no persist timer and draws no probe
    progress("window shut with nothing waiting");
    closed = mz_now();
    env.peer.set_window(Sid, 0);
    env.wait_cycles(Quiet * TickCycles);
    probes = session_frames(Sid, 1'b0, closed);
    check(probes.size() == 0, $sformatf(
          "no probe in %0d ticks while nothing waits, saw %0d", Quiet, probes.size()));

    // A segment that waits starts the timer: the first probe comes PERSIST ticks later
    progress($sformatf("HOST_SEND of %0d bytes into the shut window", Waiting));
    queued = mz_now();
    send_message(Sid, 2048, Waiting, 8, tag);
    probes = session_frames(Sid, 1'b0, queued);
    for (int cycle = 0; cycle < 4 * Persist * TickCycles && probes.size() < 2; cycle++) begin
      env.wait_cycles(1);
      probes = session_frames(Sid, 1'b0, queued);
    end
    check(probes.size() == 2, $sformatf("two probes, saw %0d", probes.size()));
    if (probes.size() == 2) begin
      longint first = probes[0].first_valid_cycle - queued;
      longint second = probes[1].first_valid_cycle - probes[0].first_valid_cycle;
      progress($sformatf(
               "probes %0d cycles after the HOST_SEND and %0d after each other", first, second));
      check(
          first >= Persist * TickCycles - Slack && first <= Persist * TickCycles + Slack, $sformatf(
          "first probe %0d cycles after the HOST_SEND, expected %0d", first, Persist * TickCycles));
      check(
          second >= 2 * Persist * TickCycles - Slack && second <= 2 * Persist * TickCycles + Slack,
          $sformatf(
          "second probe %0d cycles after the first, expected %0d", second, 2 * Persist * TickCycles
          ));
    end

    progress("window opens");
    env.peer.set_window(Sid, 4000);
    expect_ok(tag, "HOST_SEND held by the shut window");
    for (int i = 0; i < 5000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++) env.wait_cycles(1);
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
