// Timer rules with a short TIMER_TICK

class mz_test_tmr_short_tick extends mz_tcp_test;
  localparam int Delack = 500;
  localparam int RtoInit = 300;
  localparam int RtoMin = 100;
  localparam int RtoMax = 2000;
  localparam int Retries = 8;
  localparam int SegmentLen = 100;
  // Cycles for the timers to take a segment's facts ("a few tens of cycles")
  localparam int TimerLag = 100;
  // A control segment on an idle port follows its cause within 200 cycles
  localparam int ControlLag = 200;
  // A resend's DDR read and start, the resend bound of the Retransmission section
  localparam int ResendLag = 220;
  // The slowest ring write response of the DDR model (30 cycles), the stop of a session
  // behind every other session's waiting facts (36 cycles plus one a session) and the
  // handback bound of ceil(mss / 8) + 64 cycles at mss 1,448
  localparam int HandbackLimit = 30 + 36 + mz_pkg::CfgSessions + (1448 + 7) / 8 + 64;

  function new(mz_tb_env env);
    super.new(env, "tmr_short_tick");
    watchdog_cycles = 200000;
  endfunction

  // The peer sends one in-order segment; the engine acknowledges it DELACK ticks later
  task delayed_ack(int sid, int tick_cycles);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] ack = peer.snd_nxt + 32'(SegmentLen);
    int index = env.mac_rx.queued;
    longint data_end;
    longint earliest;
    longint latest;
    mz_frame_q acks;
    mz_frame found = null;
    env.peer.send_data(sid, pattern(SegmentLen, tick_cycles));
    while (rx_end_cycle(index) < 0) env.wait_cycles(1);
    data_end = rx_end_cycle(index);
    // The timer runs DELACK ticks from a tick boundary, give or take one tick
    earliest = data_end + longint'(Delack - 1) * tick_cycles;
    latest   = data_end + longint'(Delack + 1) * tick_cycles + TimerLag + ControlLag;
    while (mz_now() <= latest && found == null) begin
      env.wait_cycles(1);
      acks = session_frames(sid, 1'b0, data_end);
      foreach (acks[i])
      if (found == null && mz_parse_frame(acks[i].data).ack == ack) found = acks[i];
    end
    check(found != null, $sformatf(
          "TIMER_TICK %0d: pure ACK of 0x%08x within %0d cycles of the segment",
          tick_cycles,
          ack,
          latest - data_end
          ));
    if (found == null) return;
    progress($sformatf(
             "TIMER_TICK %0d: pure ACK %0d cycles after the segment, %0d to %0d allowed",
             tick_cycles,
             found.first_beat_cycle - data_end,
             earliest - data_end,
             latest - data_end
             ));
    check(found.first_beat_cycle >= earliest, $sformatf(
          "TIMER_TICK %0d: pure ACK %0d cycles after the segment, before DELACK ticks",
          tick_cycles,
          found.first_beat_cycle - data_end
          ));
  endtask

  // The peer loses one segment; the timeout resends it after RTO_INIT ticks
  task timeout_resend(int sid, int tick_cycles);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [15:0] tag;
    logic [31:0] seq = env.model.snd_nxt_of(sid);
    mz_frame_q copies;
    longint first_end;
    longint latest;
    peer.drop_list.push_back(peer.data_segments);
    send_message(sid, 0, SegmentLen, tick_cycles, tag);
    expect_ok(tag, $sformatf("TIMER_TICK %0d: HOST_SEND of %0d bytes", tick_cycles, SegmentLen));
    copies = frames_at(sid, seq);
    check(copies.size() == 1, "the segment is sent");
    if (copies.size() != 1) return;
    first_end = copies[0].last_beat_cycle;
    // No round trip has been timed, so the interval is RTO_INIT, from the commit's tick
    latest = first_end + longint'(RtoInit + 1) * tick_cycles + TimerLag + ResendLag;
    while (mz_now() <= latest && copies.size() < 2) begin
      env.wait_cycles(1);
      copies = frames_at(sid, seq);
    end
    check(copies.size() >= 2, $sformatf(
          "TIMER_TICK %0d: the lost segment 0x%08x resent within %0d cycles",
          tick_cycles,
          seq,
          latest - first_end
          ));
    if (copies.size() < 2) return;
    env.keylog.induced(sid, seq);
    progress($sformatf(
             "TIMER_TICK %0d: lost segment resent %0d cycles after the first copy",
             tick_cycles,
             copies[1].first_beat_cycle - first_end
             ));
    check(copies[1].first_beat_cycle - first_end >= longint'(RtoInit - 1) * tick_cycles, $sformatf(
          "TIMER_TICK %0d: resend not before RTO_INIT ticks", tick_cycles));
    for (int i = 0; i < 1000 && peer.rcv_nxt != seq + 32'(SegmentLen); i++) env.wait_cycles(1);
    check(peer.rcv_nxt == seq + 32'(SegmentLen), $sformatf(
          "TIMER_TICK %0d: the peer holds the resent segment", tick_cycles));
    wait_rx_idle();
  endtask

  // A ring write answered with an error hands the session back
  task ddr_error(int sid, int tick_cycles, mz_session_cfg cfg);
    logic [15:0] tag;
    int first = env.host.event_log.size();
    mz_event item = null;
    longint done_cycle;
    env.peer.suspend_acks(sid, 1'b1);
    env.ddr.error_addr_lo  = cfg.ring_base;
    env.ddr.error_addr_hi  = cfg.ring_base + (40'd1 << cfg.ring_log2);
    env.ddr.error_range_on = 1'b1;
    send_message(sid, 0, SegmentLen, tick_cycles + 50, tag);
    expect_ok(tag, $sformatf("TIMER_TICK %0d: HOST_SEND whose ring write fails", tick_cycles));
    done_cycle = mz_now();
    env.model.expect_handback(sid, 5, 0);
    env.scoreboard.flush();
    for (int cycle = 0; cycle < HandbackLimit && item == null; cycle++) begin
      for (int i = first; i < env.host.event_log.size(); i++)
      if (env.host.event_log[i].etype == mz_pkg::EVT_HANDBACK) item = env.host.event_log[i];
      if (item == null) env.wait_cycles(1);
    end
    env.ddr.error_range_on = 1'b0;
    check(item != null, $sformatf(
          "TIMER_TICK %0d: HANDBACK for the DDR error within %0d cycles of the send",
          tick_cycles,
          HandbackLimit
          ));
    if (item == null) return;
    progress($sformatf(
             "TIMER_TICK %0d: HANDBACK reason %0d %0d cycles after the send",
             tick_cycles,
             item.beats[0][27:24],
             mz_now() - done_cycle
             ));
    check(item.beats[0][27:24] == 4'd5, "handback reason DDR_ERROR");
    write_reg(12'h060, 32'h4);
  endtask

  task run_tick(int sid, int tick_cycles);
    mz_session_cfg cfg = new(sid);
    progress($sformatf("TIMER_TICK %0d on session %0d", tick_cycles, sid));
    set_timers(tick_cycles, RtoInit, RtoMin, RtoMax, Retries);
    write_reg(12'h034, 32'(Delack));
    cfg.ts_on = 1'b0;
    log_plain(cfg);
    open_session(cfg);
    delayed_ack(sid, tick_cycles);
    timeout_resend(sid, tick_cycles);
    ddr_error(sid, tick_cycles, cfg);
    wait_rx_idle();
  endtask

  task body();
    int ticks[3] = '{4, 2, 1};
    foreach (ticks[i]) run_tick(i, ticks[i]);
    drain();
  endtask
endclass
