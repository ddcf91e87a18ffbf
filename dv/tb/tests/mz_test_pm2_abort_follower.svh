// Follower written into the job queue while the leader aborts

class mz_test_pm2_abort_follower extends mz_race_test;
  localparam int Sid = 33;
  localparam int LeadTrg = 3300;
  localparam int FollowTrg = 3301;
  localparam int LeadBody = 200;
  localparam int FollowBody = 64;
  localparam logic [31:0] LeadInstr = 32'h00a20033;
  localparam logic [31:0] FollowInstr = 32'h00a20133;

  function new(mz_tb_env env);
    super.new(env, "pm2_abort_follower");
    watchdog_cycles = 400000;
  endfunction

  // Two ticks a number of cycles apart; the model takes each as it is accepted
  task pair(int gap, bit lead_fits);
    mz_tick lead = make_tick(LeadInstr, 64'd1);
    mz_tick follow = make_tick(FollowInstr, 64'd1);
    mz_event lead_outcome;
    mz_event follow_outcome;
    mz_frame_q frames;
    logic [31:0] seq_before = env.model.snd_nxt_of(Sid);
    longint unsigned rec_before = env.model.sessions[Sid].rec_seq;
    longint start = mz_now();
    string what;
    send_tick(lead);
    env.wait_cycles(gap);
    send_tick(follow);
    what = $sformatf(
        "%s, ticks %0d cycles apart",
        lead_fits ? "both fit" : "leader too large",
        follow.last_beat_cycle - lead.last_beat_cycle
    );
    wait_outcome(LeadTrg, start, lead_outcome);
    wait_outcome(FollowTrg, start, follow_outcome);
    env.wait_cycles(300);
    settle_short_aborts(Sid);
    if (lead_outcome == null || follow_outcome == null) return;
    frames = frames_since(Sid, lead.last_beat_cycle);
    if (frames.size() > 0)
      what = {
        what,
        $sformatf(
            ", leader's first beat %0d cycles after its tick",
            frames[0].first_valid_cycle - lead.last_beat_cycle
        )
      };
    progress(what);

    // Leader aborted: the follower takes the leader's numbers
    if (!lead_fits) begin
      check(
          lead_outcome.etype == mz_pkg::EVT_REFUSED &&
                lead_outcome.beats[0][39:36] == mz_pkg::RSN_PEER_WINDOW,
          $sformatf("%s: leader REFUSED with PEER_WINDOW", what));
      check(
          follow_outcome.etype == mz_pkg::EVT_FIRED &&
                follow_outcome.beats[1][111:80] == seq_before &&
                follow_outcome.beats[0][127:64] == (tls_mode ? rec_before : 0),
          $sformatf(
          "%s: follower FIRED at 0x%08x record %0d, expected 0x%08x record %0d",
          what,
          follow_outcome.beats[1][111:80],
          follow_outcome.beats[0][127:64],
          seq_before,
          tls_mode ? rec_before : 0
          ));
      check(frames.size() == 2 && frames[0].aborted && frames[0].size() <= 56 && !frames[1].aborted,
            $sformatf("%s: one aborted frame, then one whole", what));
    end else begin
      check(lead_outcome.etype == mz_pkg::EVT_FIRED && follow_outcome.etype == mz_pkg::EVT_FIRED,
            $sformatf("%s: both FIRED", what));
      check(follow_outcome.beats[1][111:80] == seq_before + 32'(wire_len(LeadBody)), $sformatf(
            "%s: follower at 0x%08x", what, follow_outcome.beats[1][111:80]));
      check(frames.size() == 2 && !frames[0].aborted && !frames[1].aborted, $sformatf(
            "%s: two whole frames", what));
    end
    wait_rx_idle();
    wait_acked(Sid);
    env.scoreboard.flush();
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd150;
    session_mode(cfg, 3);
    open_session(cfg);
    load_order(LeadTrg % 512, Sid, LeadBody);
    load_order(FollowTrg % 512, Sid, FollowBody);
    arm_ok(LeadTrg, LeadTrg % 512, LeadInstr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
           mz_pkg::COND_ANY);
    arm_ok(FollowTrg, FollowTrg % 512, FollowInstr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
           mz_pkg::COND_ANY);

    // The window takes the follower but not the leader
    progress("sweep with a window too small for the leader");
    for (int gap = 0; gap <= 30; gap++) pair(gap, 1'b0);

    progress("sweep with a window that takes both");
    env.peer.set_window(Sid, 60000);
    wait_rx_idle();
    for (int gap = 0; gap <= 30; gap++) pair(gap, 1'b1);
    drain();
    check_capture();
    if (tls_mode) check_records(1'b1);
  endtask
endclass
