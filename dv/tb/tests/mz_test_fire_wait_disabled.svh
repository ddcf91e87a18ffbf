// Fire held in the frame builder while CTRL.enable is 0

class mz_test_fire_wait_disabled extends mz_top_test;
  localparam int Sid = 0;
  localparam int Tmpl = 2;
  localparam int Trg = 2;
  localparam logic [31:0] Instr = 32'h0000_7700;
  localparam int WaitLimit = 200;
  localparam int HeldCycles = 1000;

  function new(mz_tb_env env);
    super.new(env, "fire_wait_disabled");
    watchdog_cycles = 200000;
  endfunction

  task body();
    // Cycles from the tick's first beat to the write of CTRL.enable = 0
    int delays[] = '{0, 0, 1, 2, 3};
    mz_session_cfg cfg = new(Sid);
    int held = 0;
    mz_patch_cfg no_patches[$];
    mz_bytes_t body_bytes;
    logic [15:0] tag;
    cfg.mss = 1460;
    open_session(cfg);
    for (int i = 0; i < 40; i++) body_bytes.push_back(8'(8'h30 + i));
    template_load(Tmpl, Sid, body_bytes, no_patches, 0, tag);
    expect_ok(tag, "TMPL_LOAD of a 40-byte template");
    arm_ok(Trg, Tmpl, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    write_reg(12'h048, 32'(WaitLimit));
    env.mac_tx.pace_enable  = 1'b0;
    // The model allows STALE after FIRE_WAIT_LIMIT and does not require it, so
    // each fire is decided by its event and required below
    env.model.open_outcomes = 1'b1;

    foreach (delays[round]) begin
      mz_tick hit = make_tick(Instr, 64'(round));
      int frames_before = env.mac_tx.history.size();
      int fired_before = fires_of(Trg);
      int stale_before = refusals_of(Trg, mz_pkg::RSN_STALE);
      int frames_held;
      int fired_held;
      // Disable the engine as the tick goes in, before the fire's frame can start
      fork
        send_tick(hit);
        begin
          while (!(env.feed.vif.tvalid && env.feed.vif.tready)) env.wait_cycles(1);
          env.wait_cycles(delays[round]);
          write_reg(12'h008, 32'h0);
        end
      join
      env.wait_cycles(HeldCycles);
      // A frame that started before the disable took effect leaves the round out
      frames_held = env.mac_tx.history.size() - frames_before;
      fired_held  = fires_of(Trg) - fired_before;
      write_reg(12'h008, 32'h1);
      drain();
      if (frames_held > 0 || fired_held > 0) begin
        progress($sformatf(
                 "disable %0d cycles after the tick: the frame left before it", delays[round]));
        continue;
      end
      held++;
      progress($sformatf(
               "disable %0d cycles after the tick: %0d STALE, %0d FIRED, %0d frames",
               delays[round],
               refusals_of(
                   Trg, mz_pkg::RSN_STALE
               ) - stale_before,
               fires_of(
                   Trg
               ) - fired_before,
               env.mac_tx.history.size() - frames_before
               ));
      check(refusals_of(Trg, mz_pkg::RSN_STALE) == stale_before + 1, $sformatf(
            "the hit held for %0d cycles with FIRE_WAIT_LIMIT %0d is refused with STALE",
            HeldCycles,
            WaitLimit
            ));
      check(env.mac_tx.history.size() == frames_before && fires_of(Trg) == fired_before,
            "no frame of the held fire after CTRL.enable is set again");
      env.wait_cycles(200);
    end
    check(held > 0, "at least one fire was held by the disable");

    // The engine fires again once enabled
    begin
      int fired_before = fires_of(Trg);
      send_tick(make_tick(Instr, 64'd100));
      wait_events(mz_pkg::EVT_FIRED, count_events(mz_pkg::EVT_FIRED) + 1, 2000);
      check(fires_of(Trg) == fired_before + 1, "a fire after the rounds goes on the wire");
    end
    drain();
    check_capture();
  endtask
endclass
