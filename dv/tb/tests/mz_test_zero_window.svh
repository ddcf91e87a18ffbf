// Zero window, persist probes and messages larger than the windows

class mz_test_zero_window extends mz_tcp_test;
  localparam int TickCycles = 100;
  localparam int Persist = 20;
  localparam int RtoMax = 150;
  localparam int Slack = 2 * TickCycles + 100;

  function new(mz_tb_env env);
    super.new(env, "zero_window");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg shut = new(50);
    mz_session_cfg big = new(51);
    mz_session_cfg shrunk = new(52);
    logic [15:0] tag;
    mz_event done;
    longint queued;
    write_reg(12'h020, TickCycles);
    write_reg(12'h044, Persist);
    write_reg(12'h02c, RtoMax);
    shut.peer_wscale = 0;
    shut.peer_wnd = 16'd4000;
    open_session(shut);
    big.mss = 536;
    big.cwnd_floor = 1;
    open_session(big);
    shrunk.peer_wscale = 0;
    shrunk.peer_wnd = 16'd65535;
    open_session(shrunk);

    // Probes at the persist interval, doubling, while the window is shut
    progress("zero window holds a message");
    send_message(50, 0, 1000, 1, tag);
    expect_ok(tag, "HOST_SEND before the window shuts");
    wait_segments(50, 1);
    wait_rx_idle();
    env.peer.set_window(50, 0);
    wait_rx_idle();
    // The persist timer starts once a segment waits, so the probes count from the HOST_SEND
    send_message(50, 1024, 800, 2, tag);
    queued = mz_now();
    begin
      longint start = mz_now();
      longint interval = Persist;
      mz_frame_q probes;
      logic [31:0] una = env.model.sessions[50].snd_una;
      for (int cycle = 0; cycle < 400 * TickCycles && probes.size() < 4; cycle++) begin
        env.wait_cycles(1);
        probes = session_frames(50, 1'b0, start);
      end
      check(probes.size() >= 4, $sformatf("four persist probes, saw %0d", probes.size()));
      check(session_frames(50, 1'b1, start).size() == 0, "no data while the window is shut");
      foreach (probes[i]) begin
        mz_segment segment = mz_parse_frame(probes[i].data);
        check(segment.seq == una - 32'd1 && segment.payload.size() == 0, $sformatf(
              "probe %0d seq 0x%08x, expected 0x%08x", i, segment.seq, una - 32'd1));
        if (i > 0) begin
          longint gap = probes[i].first_valid_cycle - probes[i-1].first_valid_cycle;
          interval = (2 * interval > RtoMax) ? RtoMax : 2 * interval;
          progress($sformatf("probe %0d after %0d cycles, expected %0d ticks", i, gap, interval));
          check(gap >= interval * TickCycles - Slack && gap <= interval * TickCycles + Slack,
                $sformatf(
                "probe %0d %0d cycles after the one before, expected %0d",
                i,
                gap,
                interval * TickCycles
                ));
        end else begin
          longint first = probes[0].first_valid_cycle - queued;
          progress($sformatf("first probe %0d cycles after the HOST_SEND", first));
          check(first >= Persist * TickCycles - Slack && first <= Persist * TickCycles + Slack,
                "first probe one persist interval after the HOST_SEND");
        end
      end
    end
    check(done_of(tag) == null, "the held message has not completed");
    progress("window opens");
    env.peer.set_window(50, 4000);
    expect_ok(tag, "HOST_SEND held by the zero window");

    // A message larger than the congestion window on an idle session
    progress("message larger than cwnd on an idle session");
    send_message(51, 8192, 16000, 3, tag);
    wait_done(tag, done, 60000);
    check(done != null && done.beats[0][47:40] == 8'h00,
          "16,000-byte message over ten MSS completes");
    wait_segments(51, (16000 + 535) / 536, 20000);

    // A message larger than a shrunken peer window
    progress("message larger than a shrunken window");
    env.peer.set_window(52, 3000);
    wait_rx_idle();
    send_message(52, 32768, 8000, 4, tag);
    wait_done(tag, done, 60000);
    check(done != null && done.beats[0][47:40] == 8'h00,
          "8,000-byte message over a 3,000-byte window completes");
    for (int i = 0; i < 20000 && env.peer.by_sid(52).rcv_nxt != env.model.snd_nxt_of(52); i++)
      env.wait_cycles(1);
    check(env.peer.by_sid(52).stream == pattern(8000, 4), "the peer holds the message");
    drain();
    check_capture();
  endtask
endclass
