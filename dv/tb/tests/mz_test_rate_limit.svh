// Rate limit test

class mz_test_rate_limit extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "rate_limit");
  endfunction

  task body();
    mz_session_cfg cfg = new(7);
    cfg.rate_burst  = 2;
    cfg.rate_period = 16'd20;
    open_session(cfg);
    load_order(9, 7, 64);
    arm_ok(70, 9, 32'h00aa0070, 64'd0, 10, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Two fires empty the bucket, the third is refused
    progress("three hits in a row against a burst of two");
    for (int i = 0; i < 3; i++) send_tick(make_tick(32'h00aa0070, 64'd1));
    env.wait_cycles(600);
    check(fires_of(70) == 2, $sformatf("two fires, saw %0d", fires_of(70)));
    check(refusals_of(70, 3) == 1, "one REFUSED with RATE");

    // One fire returns every 20 timer ticks
    progress("waiting 25 timer ticks for a refill");
    env.wait_cycles(25 * 575);
    send_tick(make_tick(32'h00aa0070, 64'd1));
    env.wait_cycles(400);
    check(fires_of(70) == 3, $sformatf("a refilled fire leaves, saw %0d fires", fires_of(70)));
    drain();
    check_capture();
  endtask
endclass
