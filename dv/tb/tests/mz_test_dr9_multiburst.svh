// Fast retransmit of segments read in two bursts

class mz_test_dr9_multiburst extends mz_tcp_test;
  function new(mz_tb_env env);
    super.new(env, "dr9_multiburst");
    watchdog_cycles = 300000;
  endfunction

  // Session whose second segment starts a number of bytes before a 4 KiB line
  function mz_session_cfg crossing(int sid, int ring_log2, int ahead);
    mz_session_cfg cfg = new(sid);
    cfg.mss = 1448;
    cfg.ring_log2 = ring_log2;
    cfg.ring_base = 40'h00_4000_0000 + 40'(sid) * 40'h10_0000;
    cfg.snd_nxt = 32'h7700_0000 + 32'(4096 - ahead - 1448);
    return cfg;
  endfunction

  task body();
    mz_session_cfg cases[3];
    string what[3] = '{
        "ring end, 4 beats before it",
        "ring end, 63 beats before it",
        "4 KiB line inside an 8 KiB ring, 4 beats before it"
    };
    longint worst = -1;
    cases[0] = crossing(53, 12, 64);
    cases[1] = crossing(54, 12, 1000);
    cases[2] = crossing(55, 13, 64);
    foreach (cases[i]) begin
      log_plain(cases[i]);
      open_session(cases[i]);
    end

    // Read latency 100 for the first burst and 160 for the second. A 4 KiB ring holds
    // too few full segments behind the loss, so small messages bring the duplicate ACKs.
    foreach (cases[i]) begin
      longint delay;
      progress(what[i]);
      env.ddr.read_latency_script = {100, 160};
      if (cases[i].ring_log2 == 12) lose_one(cases[i].sid, 8192 * i, 2896, 1, i, delay, 3);
      else lose_one(cases[i].sid, 8192 * i, 6000, 1, i, delay);
      check(delay >= 0 && delay <= 220, $sformatf(
            "%s: resend %0d cycles after the third duplicate ACK, limit 220", what[i], delay));
      check(aborted_frames(cases[i].sid) == 0, $sformatf("%s: no aborted resend", what[i]));
      check(env.ddr.read_latency_script.size() == 0, $sformatf(
            "%s: the resend read two bursts", what[i]));
      if (delay > worst) worst = delay;
    end
    if (worst >= 0) $display("FIGURE dr9_resend_cycles %0d cycles limit 220", worst);
    check(env.scoreboard.resends == 3, $sformatf("three resends, saw %0d", env.scoreboard.resends));
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
