// Retransmission timeout, backoff and retry limit

class mz_test_rto_backoff extends mz_tcp_test;
  localparam int TickCycles = 100;
  localparam int RtoInit = 40;
  localparam int RtoMin = 30;
  localparam int RtoMax = 150;
  localparam int Retries = 4;
  // A timer tick of phase, and the DDR read of a resend
  localparam int Slack = 2 * TickCycles + 400;

  function new(mz_tb_env env);
    super.new(env, "rto_backoff");
    watchdog_cycles = 400000;
  endfunction

  // Send one unacknowledged segment and follow its timeouts until handback
  task unanswered(int sid, int first_rto);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] seq = env.model.snd_nxt_of(sid);
    logic [15:0] tag;
    mz_event handed;
    mz_frame_q copies;
    longint expected;
    int rto = first_rto;
    env.peer.suspend_acks(sid, 1'b1);
    send_message(sid, 4096 * (sid - 40), 500, sid, tag);
    expect_ok(tag, "HOST_SEND of 500 bytes");
    env.model.expect_handback(sid, 3, 0);
    env.scoreboard.flush();
    wait_handback(sid, (RtoInit + 2 * RtoMax * Retries) * TickCycles, handed);
    copies = frames_at(sid, seq);
    check(copies.size() == Retries, $sformatf(
          "session %0d: %0d copies of the segment, expected the first and %0d resends",
          sid,
          copies.size(),
          Retries - 1
          ));
    expected = copies.size() > 0 ? copies[0].first_valid_cycle : 0;
    for (int i = 1; i <= Retries; i++) begin
      longint seen;
      expected += longint'(rto) * TickCycles;
      if (i < Retries && i < copies.size()) seen = copies[i].first_valid_cycle;
      else if (i == Retries && handed != null) seen = handed.cycle;
      else continue;
      progress($sformatf(
               "session %0d: timeout %0d after %0d ticks at cycle %0d, expected %0d",
               sid,
               i,
               rto,
               seen,
               expected
               ));
      check(seen >= expected - Slack && seen <= expected + Slack, $sformatf(
            "session %0d: timeout %0d at cycle %0d, expected %0d +- %0d",
            sid,
            i,
            seen,
            expected,
            Slack
            ));
      expected = seen;
      rto = (2 * rto > RtoMax) ? RtoMax : 2 * rto;
    end
    env.wait_cycles(RtoMax * TickCycles);
    check(frames_at(sid, seq).size() == copies.size(), "nothing resent after the handback");
  endtask

  task body();
    mz_session_cfg fresh = new(44);
    mz_session_cfg sampled = new(45);
    set_timers(TickCycles, RtoInit, RtoMin, RtoMax, Retries);
    open_session(fresh);
    open_session(sampled);

    // No round trip measured: the first timeout is RTO_INIT
    progress("timeouts without a round-trip sample");
    unanswered(44, RtoInit);

    // Short round trips bring the timeout down to RTO_MIN
    progress("timeouts after round-trip samples");
    for (int i = 0; i < 4; i++) begin
      logic [15:0] tag;
      send_message(45, 4096 * 5 + 1024 * i, 700, i, tag);
      expect_ok(tag, "acknowledged HOST_SEND");
      env.wait_cycles(1000);
    end
    unanswered(45, RtoMin);
    drain();
    check_capture();
  endtask
endclass
