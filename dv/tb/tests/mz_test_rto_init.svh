// First timeout taken from RTO_INIT outside the bounds

class mz_test_rto_init extends mz_tcp_test;
  localparam int TickCycles = 100;
  localparam int RtoMin = 30;
  localparam int RtoMax = 150;
  localparam int Slack = 2 * TickCycles + 400;

  function new(mz_tb_env env);
    super.new(env, "rto_init");
    watchdog_cycles = 300000;
  endfunction

  // One unacknowledged segment on a fresh session; its first resend comes after RTO_INIT
  task first_timeout(int sid, int rto_init);
    mz_session_cfg cfg = new(sid);
    logic [15:0] tag;
    logic [31:0] seq;
    mz_frame_q copies;
    longint gap;
    write_reg(12'h024, 32'(rto_init));
    log_plain(cfg);
    open_session(cfg);
    env.peer.suspend_acks(sid, 1'b1);
    seq = env.model.snd_nxt_of(sid);
    send_message(sid, 0, 400, sid, tag);
    expect_ok(tag, "HOST_SEND of 400 bytes");
    for (int i = 0; i < 2 * (rto_init + RtoMax) * TickCycles && frames_at(sid, seq).size() < 2; i++)
      env.wait_cycles(1);
    copies = frames_at(sid, seq);
    check(copies.size() >= 2, $sformatf("session %0d: the segment is resent", sid));
    if (copies.size() < 2) return;
    env.keylog.induced(sid, seq);
    gap = copies[1].first_valid_cycle - copies[0].first_valid_cycle;
    progress($sformatf(
             "session %0d: RTO_INIT %0d ticks, first resend after %0d cycles", sid, rto_init, gap));
    check(
        gap >= rto_init * TickCycles - Slack && gap <= rto_init * TickCycles + Slack, $sformatf(
        "session %0d: first resend after %0d cycles, expected %0d", sid, gap, rto_init * TickCycles
        ));
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(env.peer.by_sid(sid));
    wait_rx_idle();
  endtask

  task body();
    set_timers(TickCycles, 40, RtoMin, RtoMax, 8);

    // Below RTO_MIN and above RTO_MAX, RTO_INIT is used as written
    first_timeout(36, RtoMin / 2);
    first_timeout(37, 2 * RtoMax);
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
