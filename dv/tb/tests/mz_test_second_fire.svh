// Second fire timing

class mz_test_second_fire extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "second_fire");
  endfunction

  task body();
    mz_session_cfg cfg = new(1);
    mz_tick hit;
    mz_frame first;
    mz_frame second;
    longint worst_gap = -1;
    cfg.ts_on = 1'b1;
    open_session(cfg);
    load_order(1, 1, 200);
    load_order(2, 1, 180);
    arm_ok(40, 1, 32'h000a0001, 64'd500, 3);
    arm_ok(41, 2, 32'h000a0001, 64'd500, 3);

    for (int round = 0; round < 3; round++) begin
      int frames_before = env.scoreboard.fire_frames.size();
      progress($sformatf("round %0d: one tick, two hits on session 1", round));
      hit = make_tick(32'h000a0001, 64'd400 + round);
      send_tick(hit);
      wait_events(mz_pkg::EVT_FIRED, 2 * (round + 1), 3000);
      env.wait_cycles(50);
      if (env.scoreboard.fire_frames.size() >= frames_before + 2) begin
        longint gap;
        first = env.scoreboard.fire_frames[frames_before];
        second = env.scoreboard.fire_frames[frames_before+1];
        gap = second.first_valid_cycle - first.last_beat_cycle;
        if (gap > worst_gap) worst_gap = gap;
        check(gap <= 3, $sformatf("second frame started %0d cycles after the first ended", gap));
        check(latency_since(hit) <= 12, $sformatf("tick to wire %0d cycles", latency_since(hit)));
      end else check(1'b0, "two fire frames on the wire");
    end
    // Report only a measured figure

    if (worst_gap >= 0) $display("FIGURE second_fire_gap_cycles %0d cycles limit 3", worst_gap);
    drain();
    check_capture();
  endtask
endclass
