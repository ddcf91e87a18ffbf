// Fast retransmit of 1,460-byte segments split at a 4 KiB line

class mz_test_sr6_resend_1460 extends mz_tcp_test;
  localparam int Mss = 1460;
  localparam int Message = 5 * Mss;

  function new(mz_tb_env env);
    super.new(env, "sr6_resend_1460");
    watchdog_cycles = 600000;
  endfunction

  // Session whose second segment starts a number of bytes before a 4 KiB line of its ring
  function mz_session_cfg crossing(int sid, int ahead);
    mz_session_cfg cfg = new(sid);
    cfg.mss = Mss;
    cfg.ring_log2 = 13;
    cfg.ring_base = 40'h00_6000_0000 + 40'(sid) * 40'h10_0000;
    cfg.snd_nxt = 32'h5500_0000 + 32'(4096 - ahead - Mss);
    return cfg;
  endfunction

  task body();
    // Bytes of the lost segment before the line, and the two read latencies
    int ahead[7] = '{1396, 1396, 1396, 336, 320, 328, 64};
    int first_latency[7] = '{100, 160, 160, 100, 100, 100, 160};
    int second_latency[7] = '{160, 100, 160, 160, 160, 160, 100};
    mz_session_cfg cases[7];
    longint worst = -1;
    foreach (cases[i]) begin
      cases[i] = crossing(56 + i, ahead[i]);
      log_plain(cases[i]);
      open_session(cases[i]);
    end
    foreach (cases[i]) begin
      longint delay;
      int reads_before = env.ddr.reads_accepted;
      string what = $sformatf(
          "%0d bytes before the line, %0d lines in the first read, latencies %0d then %0d",
          ahead[i],
          ((ahead[i] + (4096 - ahead[i]) % 16) + 15) / 16,
          first_latency[i],
          second_latency[i]
      );
      progress(what);
      env.ddr.read_latency_script = {first_latency[i], second_latency[i]};
      lose_one(cases[i].sid, 8192 * i, Message, 1, i + 1, delay);
      check(delay >= 0 && delay <= 220, $sformatf(
            "%s: resend %0d cycles after the third duplicate ACK, limit 220", what, delay));
      check(aborted_frames(cases[i].sid) == 0, $sformatf("%s: the resend never ran dry", what));
      check(env.ddr.read_latency_script.size() == 0 && env.ddr.reads_accepted - reads_before >= 2,
            $sformatf(
            "%s: the resend read took %0d bursts", what, env.ddr.reads_accepted - reads_before));
      if (delay > worst) worst = delay;
    end
    if (worst >= 0) $display("FIGURE sr6_resend_1460_cycles %0d cycles limit 220", worst);
    check(env.scoreboard.resends == 7, $sformatf("seven resends, saw %0d", env.scoreboard.resends));
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
