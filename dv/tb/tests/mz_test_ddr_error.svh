// DDR error test

class mz_test_ddr_error extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "ddr_error");
  endfunction

  task body();
    mz_session_cfg cfg = new(14);
    mz_session_cfg other = new(15);
    logic [31:0] value;
    logic [1:0] resp;
    open_session(cfg);
    open_session(other);
    load_order(40, 14, 150);
    load_order(41, 15, 150);
    arm_ok(140, 40, 32'h00dd0014, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(141, 41, 32'h00dd0015, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    write_reg(12'h064, 32'h4);

    // Hold the peer's ACK so that the handback sees the fire unacknowledged
    env.peer.suspend_acks(14, 1'b1);
    env.ddr.error_addr_lo  = cfg.ring_base;
    env.ddr.error_addr_hi  = cfg.ring_base + (40'd1 << cfg.ring_log2);
    env.ddr.error_range_on = 1'b1;
    progress("fire whose ring write is answered with SLVERR");
    send_tick(make_tick(32'h00dd0014, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, 1, 2000);
    env.model.expect_handback(14, 5, 0);
    env.scoreboard.flush();
    wait_events(mz_pkg::EVT_HANDBACK, 1, 5000);
    env.ddr.error_range_on = 1'b0;
    env.host.read_reg(12'h060, value, resp);
    check(value[2], "IRQ_STATUS DDR error bit set");
    check(env.ctl.irq, "irq asserted");
    env.host.read_reg(12'h12c, value, resp);
    check(value >= 1, $sformatf("DDR_ERRORS counts %0d", value));
    write_reg(12'h060, 32'h4);

    // The other session goes on, the failed one refuses
    progress("both triggers hit after the handback");
    send_tick(make_tick(32'h00dd0014, 64'd1));
    send_tick(make_tick(32'h00dd0015, 64'd1));
    env.wait_cycles(500);
    check(refusals_of(140, 5) == 1, "hit on the failed session refused with SESSION");
    check(fires_of(141) == 1, "the other session still fires");
    drain();
    check_capture();
  endtask
endclass
