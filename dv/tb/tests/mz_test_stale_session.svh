// Stale session test

class mz_test_stale_session extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "stale_session");
  endfunction

  task body();
    mz_session_cfg cfg = new(9);
    logic [15:0] tag;
    open_session(cfg);
    load_order(30, 9, 72);
    arm_ok(90, 30, 32'h00cc0090, 64'd0, 5, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(91, 30, 32'h00cc0091, 64'd0, 5, mz_pkg::SPEC_NONE, 1'b1, mz_pkg::COND_ANY);

    progress("host handback, then a hit");
    handback(9, tag);
    expect_ok(tag, "SESS_HANDBACK");
    wait_events(mz_pkg::EVT_HANDBACK, 1, 2000);
    send_tick(make_tick(32'h00cc0090, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(90, 5) == 1, "hit on a handed-back session refused with SESSION");
    check(env.mac_tx.whole_frames + env.mac_tx.aborted_frames == 0,
          "no frame for a handed-back session");

    progress("reinstall, then a hit of the old generation");
    cfg.snd_nxt = 32'h5000_0000;
    open_session(cfg);
    send_tick(make_tick(32'h00cc0091, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(91, 5) == 1, "hit of an old generation refused with SESSION");

    // The refusal removed the trigger
    disarm(91, tag);
    env.wait_cycles(200);
    send_tick(make_tick(32'h00cc0091, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(91) == 1, "the removed trigger never hits again");
    drain();
  endtask
endclass
