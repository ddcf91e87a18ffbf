// Kill switch test

class mz_test_kill_switch extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "kill_switch");
  endfunction

  task body();
    for (int sid = 0; sid < 2; sid++) begin
      mz_session_cfg cfg = new(32 + sid);
      open_session(cfg);
      load_order(20 + sid, 32 + sid, 80);
      arm_ok(80 + sid, 20 + sid, 32'h00bb0000 + 32'(sid), 64'd0, 10, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    end

    progress("kill all");
    write_reg(12'h008, 32'h3);
    send_tick(make_tick(32'h00bb0000, 64'd1));
    send_tick(make_tick(32'h00bb0001, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(80, 4) == 1 && refusals_of(81, 4) == 1, "both refused with KILL");

    progress("kill session 33 only, through KILL_HI");
    write_reg(12'h008, 32'h1);
    write_reg(12'h014, 32'h2);
    send_tick(make_tick(32'h00bb0000, 64'd1));
    send_tick(make_tick(32'h00bb0001, 64'd1));
    env.wait_cycles(300);
    check(fires_of(80) == 1, "session 32 fires");
    check(refusals_of(81, 4) == 2, "session 33 refused with KILL again");

    progress("kill mask cleared");
    write_reg(12'h014, 32'h0);
    send_tick(make_tick(32'h00bb0001, 64'd1));
    env.wait_cycles(300);
    check(fires_of(81) == 1, "session 33 fires after the mask is cleared");
    drain();
    check_capture();
  endtask
endclass
