// Plain TCP fire test

class mz_test_fire_basic extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "fire_basic");
  endfunction

  task run_case(bit vlan_on, int sid, int trg, int tmpl);
    mz_session_cfg cfg = new(sid);
    mz_tick hit;
    cfg.vlan_on = vlan_on;
    cfg.ts_on   = 1'b1;
    progress($sformatf("session %0d %s 802.1Q", sid, vlan_on ? "with" : "without"));
    open_session(cfg);
    load_order(tmpl, sid, 214);
    arm_ok(trg, tmpl, 32'h0004a1 + 32'(sid), 64'd6431250000, 2);

    // A price miss, then two hits that advance the counters
    send_tick(make_tick(32'h0004a1 + 32'(sid), 64'd6431250001));
    env.wait_cycles(60);
    hit = make_tick(32'h0004a1 + 32'(sid), 64'd6431250000);
    send_tick(hit);
    env.wait_cycles(300);
    check(latency_since(hit) >= 0, "fire frame started after the tick");
    send_tick(make_tick(32'h0004a1 + 32'(sid), 64'd6431249999));
    env.wait_cycles(300);
    check(fires_of(trg) == 2, $sformatf("trigger %0d fired twice, saw %0d", trg, fires_of(trg)));
  endtask

  task body();
    run_case(1'b0, 3, 17, 5);
    run_case(1'b1, 4, 18, 6);
    drain();
    check(env.scoreboard.frames_matched == 4, $sformatf(
          "4 frames matched, saw %0d", env.scoreboard.frames_matched));
    check_capture();
  endtask
endclass
