// Fast retransmit latency and content

class mz_test_fast_retransmit extends mz_tcp_test;
  localparam int Sid = 43;

  function new(mz_tb_env env);
    super.new(env, "fast_retransmit");
    watchdog_cycles = 300000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    longint worst = -1;
    cfg.mss   = 1000;
    cfg.ts_on = 1'b1;
    log_plain(cfg);
    open_session(cfg);

    // Lose a different segment of each message, DDR read latency 100 to 160
    env.ddr.set_read_latency(100, 160);
    for (int round = 0; round < 4; round++) begin
      longint delay;

      // Run the timestamp clock at its finest unit, then past its coarsest, which acts as 40
      if (round % 2 == 0) begin
        write_reg(12'h050, (round == 0) ? 32'd12 : 32'd45);
        env.wait_cycles(200);
      end
      progress($sformatf("message %0d loses segment %0d", round, 1 + round % 2));
      lose_one(Sid, 8192 * round, 6000, 1 + round % 2, round, delay);
      check(delay >= 0 && delay <= 220, $sformatf(
            "resend %0d cycles after the third duplicate ACK, limit 220", delay));
      if (delay > worst) worst = delay;
    end
    if (worst >= 0) $display("FIGURE fast_retransmit_cycles %0d cycles limit 220", worst);
    check(env.scoreboard.resends == 4, $sformatf("four resends, saw %0d", env.scoreboard.resends));
    check(aborted_frames(Sid) == 0, "no resend ran dry");
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
