// Generation wrap test

class mz_test_dr6_generation extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dr6_generation");
  endfunction

  task body();
    mz_session_cfg cfg = new(6);
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
    open_session(cfg);
    load_order(95, 6, 64);
    arm_ok(600, 95, 32'h00d60000, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Fifteen more installs are allowed, the sixteenth would reuse the generation
    for (int round = 1; round <= 16; round++) begin
      handback(6, tag);
      expect_ok(tag, "SESS_HANDBACK");
      install(cfg, tag);
      done_status(tag, status, detail);
      if (round < 16) check(status == 8'h00, $sformatf("install %0d accepted", round + 1));
      else
        check(status == 8'h07, $sformatf(
              "install %0d rejected with BUSY, saw 0x%02x", round + 1, status));
    end

    // The old trigger is refused and removed, then the install goes through
    progress("hit on the stale trigger");
    send_tick(make_tick(32'h00d60000, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(600, 5) == 1, "stale trigger refused with SESSION");
    check(env.mac_tx.whole_frames == 0, "nothing sent");
    open_session(cfg);
    drain();
  endtask
endclass
