// Fires refused for the congestion window, then let through by an ACK

class mz_test_refuse_cwnd extends mz_tcp_test;
  function new(mz_tb_env env);
    super.new(env, "refuse_cwnd");
    watchdog_cycles = 300000;
  endfunction

  // Fire once and wait for the outcome
  task hit(logic [31:0] instr);
    send_tick(make_tick(instr, 64'd1));
    env.wait_cycles(400);
  endtask

  task body();
    mz_session_cfg configs[2];
    configs[0] = new(36);
    configs[1] = new(37);
    configs[1].rec_seq = 0;
    configs[1].ts_on = 1'b1;
    tls_session(configs[1], 8);
    foreach (configs[i]) begin
      // A window of ten small segments and a floor below it, so that cwnd decides
      configs[i].mss = 100;
      configs[i].cwnd_floor = 1;
      if (i == 0) log_plain(configs[i]);
      open_session(configs[i]);
      load_order(176 + i, configs[i].sid, 128);
      arm_ok(960 + 2 * i, 176 + i, 32'h00e90000 + 32'(i), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      arm_ok(961 + 2 * i, 176 + i, 32'h00e90100 + 32'(i), 64'd0, 255, mz_pkg::SPEC_NONE, 1'b1,
             mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);

    foreach (configs[i]) begin
      int sid = configs[i].sid;
      int len = 128 + ((i == 0) ? 0 : 22);
      // The congestion window starts at ten segments (the guide, Timers and congestion control)
      int room = 10 * configs[i].mss / len;
      logic [31:0] header_instr = 32'h00e90000 + 32'(i);
      logic [31:0] none_instr = 32'h00e90100 + 32'(i);
      progress($sformatf(
               "session %0d: %0d fires of %0d bytes fill cwnd %0d with the ACKs held",
               sid,
               room,
               len,
               10 * configs[i].mss
               ));
      env.peer.suspend_acks(sid, 1'b1);
      for (int n = 0; n < room; n++) hit(header_instr);
      check(fires_of(960 + 2 * i) == room, $sformatf(
            "session %0d: %0d fires within cwnd, saw %0d", sid, room, fires_of(960 + 2 * i)));

      // One more with spec=header aborts, and one with spec=none starts no frame
      hit(header_instr);
      hit(none_instr);
      check(refusals_of(960 + 2 * i, 1) == 1, $sformatf(
            "session %0d: spec=header fire refused with CWND", sid));
      check(refusals_of(961 + 2 * i, 1) == 1, $sformatf(
            "session %0d: spec=none fire refused with CWND", sid));

      // The ACK opens cwnd and both fire
      env.peer.suspend_acks(sid, 1'b0);
      env.peer.flush_acks();
      wait_rx_idle();
      hit(header_instr);
      hit(none_instr);
      check(fires_of(960 + 2 * i) == room + 1 && fires_of(961 + 2 * i) == 1, $sformatf(
            "session %0d: both fire after the ACK", sid));
    end
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
