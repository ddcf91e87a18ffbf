// Window shrinking while a speculative frame's header is on the wire

class mz_test_late_abort extends mz_race_test;
  localparam int Sid = 36;
  localparam int Trg = 3600;
  localparam int Body = 200;
  localparam int OpenWindow = 1000;
  localparam int ShutWindow = 100;
  localparam logic [31:0] Instr = 32'h00ab0036;

  function new(mz_tb_env env);
    super.new(env, "late_abort");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_beat_hold hold = new(5, 7, 4);
    int aborted_seen = 0;
    int whole_seen = 0;
    longint first_abort = -1;
    longint last_abort = -1;
    longint first_whole = -1;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(OpenWindow);
    session_mode(cfg, 2);
    open_session(cfg);
    load_order(Sid, Sid, Body);
    arm_ok(Trg, Sid, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Hold beats 5, 6 and 7 of every frame for four cycles each
    env.mac_tx.hold_policy = hold;
    env.model_ticks = 1'b0;
    for (int delay = -24; delay <= 16; delay++) begin
      mz_tick hit = make_tick(Instr, 64'd1);
      mz_event outcome;
      mz_frame_q frames;
      longint offset;
      logic [31:0] seq_before = env.model.snd_nxt_of(Sid);
      logic [15:0] id_before = env.model.wire_ip_id[Sid];
      longint start = mz_now();
      tick_with_window(hit, Sid, ShutWindow, delay, offset);
      wait_outcome(Trg, start, outcome);
      env.wait_cycles(200);
      if (outcome == null) continue;
      frames = frames_since(Sid, hit.last_beat_cycle);

      // The engine decides, the model replays with the window that decision saw
      if (outcome.etype == mz_pkg::EVT_FIRED) begin
        whole_seen++;
        if (whole_seen == 1) first_whole = offset;
        replay_tick(hit, Sid, 16'(OpenWindow));
        check(outcome.beats[1][111:80] == seq_before, $sformatf(
              "ACK %0d cycles after the tick: FIRED at 0x%08x, expected 0x%08x",
              offset,
              outcome.beats[1][111:80],
              seq_before
              ));
        check(frames.size() >= 1 && !frames[0].aborted, $sformatf(
              "ACK %0d cycles after the tick: the FIRED frame left whole", offset));
      end else begin
        aborted_seen++;
        if (aborted_seen == 1) first_abort = offset;
        last_abort = offset;
        replay_tick(hit, Sid, 16'(ShutWindow));
        check(outcome.beats[0][39:36] == mz_pkg::RSN_PEER_WINDOW, $sformatf(
              "ACK %0d cycles after the tick: REFUSED with reason %0d, expected PEER_WINDOW",
              offset,
              outcome.beats[0][39:36]
              ));
        // A check that settles before the frame starts leaves nothing on the wire
        check(frames.size() == 0 || (frames[0].aborted && frames[0].size() <= 56), $sformatf(
              "ACK %0d cycles after the tick: the frame aborted by beat 6 (%0d bytes)",
              offset,
              (frames.size() > 0) ? frames[0].size() : -1
              ));
        check(env.model.snd_nxt_of(Sid) == seq_before && env.model.wire_ip_id[Sid] == id_before,
              "nothing committed for the aborted frame");
      end
      foreach (frames[i])
      check(!frames[i].aborted || frames[i].size() <= 56, $sformatf(
            "ACK %0d cycles after the tick: aborted frame of %0d bytes passed beat 6",
            offset,
            frames[i].size()
            ));
      progress($sformatf(
               "ACK %0d cycles after the tick's last beat: %s, %0d bytes on the wire",
               offset,
               (outcome.etype == mz_pkg::EVT_FIRED) ? "frame whole, FIRED" : "frame aborted, REFUSED",
               (frames.size() > 0) ? frames[0].size() : 0
               ));

      // Open the window again for the next round
      env.peer.set_window(Sid, OpenWindow);
      wait_rx_idle();
      wait_acked(Sid);
      env.scoreboard.flush();
    end
    env.mac_tx.hold_policy = null;
    progress($sformatf(
             "%0d aborted (ACK at %0d to %0d cycles), %0d whole (first at %0d cycles)",
             aborted_seen,
             first_abort,
             last_abort,
             whole_seen,
             first_whole
             ));
    check(aborted_seen > 0 && whole_seen > 0, "both outcomes of the late window check were seen");
    drain();
    check_capture();
    if (tls_mode) check_records(1'b0);
  endtask
endclass
