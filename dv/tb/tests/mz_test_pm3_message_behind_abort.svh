// Queued host message and a fire that aborts

class mz_test_pm3_message_behind_abort extends mz_race_test;
  localparam int Sid = 34;
  localparam int Trg = 3400;
  localparam int Tmpl = 34;
  localparam int FireBody = 240;
  localparam int FirstLen = 600;
  localparam int SecondLen = 1000;
  localparam int Mss = 200;
  localparam int OpenWindow = 1000;
  // Takes one segment of the message but not the fire
  localparam int ShutWindow = 210;
  localparam logic [31:0] Instr = 32'h00a30034;

  function new(mz_tb_env env);
    super.new(env, "pm3_message_behind_abort");
    watchdog_cycles = 600000;
  endfunction

  task round(int delay, ref int refused, ref int fired);
    mz_peer_session peer = env.peer.by_sid(Sid);
    mz_tick hit = make_tick(Instr, 64'd1);
    logic [127:0] word;
    logic [15:0] first_tag;
    logic [15:0] second_tag;
    mz_event outcome;
    mz_frame_q frames;
    logic [31:0] fire_seq;
    logic [31:0] message_seq = 0;
    longint unsigned rec_before;
    longint offset;
    longint start;

    // A first message stays unacknowledged, so the second one cannot start
    peer.ack_suspended = 1'b1;
    send_message(Sid, 0, FirstLen, delay, first_tag);
    expect_ok(first_tag, "first HOST_SEND");
    write_buffer(4096, pattern(SecondLen, delay + 100));
    word  = send_word(Sid, 4096, SecondLen, second_tag);
    start = mz_now();
    env.host.command({word});
    env.wait_cycles(200);
    check(session_frames(Sid, 1'b1, start).size() == 0, "the second message waits");
    fire_seq = env.model.snd_nxt_of(Sid);
    rec_before = env.model.sessions[Sid].rec_seq;

    // The ACK takes the first message and shuts the window below the fire
    start = mz_now();
    peer.ack_suspended = 1'b0;
    tick_with_window(hit, Sid, ShutWindow, delay, offset);
    wait_outcome(Trg, start, outcome);
    if (outcome == null) return;
    env.wait_cycles(300);

    // Replay in the engine's order: the fire, then the message
    if (outcome.etype == mz_pkg::EVT_FIRED) begin
      fired++;
      replay_tick(hit, Sid, 16'(OpenWindow));
    end else begin
      refused++;
      check(
          outcome.beats[0][39:36] == mz_pkg::RSN_PEER_WINDOW, $sformatf(
          "ACK %0d cycles after the tick: REFUSED with reason %0d", offset, outcome.beats[0][39:36]
          ));
      replay_tick(hit, Sid, 16'(ShutWindow));
    end
    env.model.command({word});
    env.scoreboard.flush();
    expect_ok(second_tag, "second HOST_SEND");
    frames = session_frames(Sid, 1'b1, hit.last_beat_cycle);
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      if (segment.payload.size() != wire_len(FireBody) || outcome.etype != mz_pkg::EVT_FIRED) begin
        message_seq = segment.seq;
        break;
      end
    end
    progress($sformatf(
             "ACK %0d cycles after the tick: fire %s, message at 0x%08x",
             offset,
             (outcome.etype == mz_pkg::EVT_FIRED) ? "FIRED" : "REFUSED",
             message_seq
             ));
    if (outcome.etype == mz_pkg::EVT_FIRED)
      check(message_seq == fire_seq + 32'(wire_len(FireBody)), $sformatf(
            "ACK %0d cycles after the tick: message behind the fire at 0x%08x", offset, message_seq
            ));
    else
      check(message_seq == fire_seq, $sformatf(
            "ACK %0d cycles after the tick: message at the refused fire's 0x%08x, seen 0x%08x",
            offset,
            fire_seq,
            message_seq
            ));
    if (tls_mode)
      check(
          env.model.sessions[Sid].rec_seq == rec_before + 2 - (outcome.etype != mz_pkg::EVT_FIRED),
          "records advance only for what left");

    // Reopen the window, then check the stream has no hole
    env.peer.set_window(Sid, OpenWindow);
    wait_rx_idle();
    wait_acked(Sid);
    check_stream(Sid, $sformatf("ACK %0d cycles after the tick", offset));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    int refused = 0;
    int fired = 0;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(OpenWindow);
    cfg.mss = Mss;
    session_mode(cfg, 4);
    open_session(cfg);
    load_order(Tmpl, Sid, FireBody);
    arm_ok(Trg, Tmpl, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.model_ticks = 1'b0;
    for (int delay = -24; delay <= 12; delay += 2) round(delay, refused, fired);
    progress($sformatf("fire refused %0d times, fired %0d times", refused, fired));
    check(refused > 0 && fired > 0, "both outcomes of the fire were seen");
    drain();
    check_capture();
    if (tls_mode) check_records(1'b1);
  endtask
endclass
