// ACK of a session's only descriptor beside the push of the next one

class mz_test_desc_pop_push extends mz_recovery_test;
  localparam int TickCycles = 4;
  localparam int RtoInit = 600;
  localparam int RtoMin = 300;
  localparam int RtoMax = 2400;
  localparam int Retries = 8;
  localparam int Mss = 200;
  localparam int MessageLen = 2 * Mss;
  // Cycles from the first segment's last beat to the put of the ACK. The ACK's last
  // beat then sweeps from about 23 cycles before the second segment's last beat to
  // about 7 after it, one cycle at a time.
  localparam int FirstWait = 0;
  localparam int LastWait = 30;
  // The ACK of new data restarts the timer. Its interval is then RTO_INIT, or RTO_MIN
  // when the first segment gave a round-trip sample (its round trip of a few tens of
  // cycles gives SRTT + 4 * RTTVAR far below RTO_MIN), so at most RTO_INIT ticks. One
  // tick is added for the tick the restart falls in, 100 cycles for the timers to take
  // the ACK ("a few tens of cycles") and 220 cycles for the resend's DDR read and start,
  // the resend bound of the Retransmission section.
  localparam int ResendLimit = (RtoInit + 1) * TickCycles + 100 + 220;
  // The resend's 32 beats, the peer's 7-beat ACK and the timers taking it
  localparam int AckLimit = 32 + 7 + 100;

  int missed;

  function new(mz_tb_env env);
    super.new(env, "desc_pop_push");
    watchdog_cycles = 400000;
    missed = 0;
  endfunction

  // Wait for a whole frame of a session at a sequence number, from a place in the history
  task wait_frame(int sid, logic [31:0] seq, int limit, inout int seen, output mz_frame found);
    found = null;
    for (int cycle = 0; cycle < limit && found == null; cycle++) begin
      env.wait_cycles(1);
      while (found == null && seen < env.mac_tx.history.size()) begin
        mz_frame   frame = env.mac_tx.history[seen];
        mz_segment segment = mz_parse_frame(frame.data);
        seen++;
        if (frame.aborted || !of_session(segment, sid)) continue;
        if (segment.seq == seq && segment.payload.size() > 0) found = frame;
      end
    end
  endtask

  // One point of the sweep on a fresh session
  task point(int sid, int ack_wait);
    mz_session_cfg cfg = new(sid);
    mz_peer_session peer;
    mz_frame first;
    mz_frame second;
    mz_frame resent;
    mz_frame ack;
    mz_event item;
    logic [15:0] send_tag;
    logic [15:0] back_tag;
    logic [31:0] base;
    longint ack_end;
    int seen = env.mac_tx.history.size();
    int after_first;
    cfg.mss   = Mss;
    cfg.ts_on = 1'b0;
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(sid);
    env.peer.suspend_acks(sid, 1'b1);
    peer.drop_list.push_back(peer.data_segments + 1);
    base = env.model.snd_nxt_of(sid);

    // Send S1 and S2 back to back; the peer loses S2
    send_message(sid, 0, MessageLen, sid, send_tag);
    wait_frame(sid, base, 5000, seen, first);
    after_first = seen;
    check(first != null, $sformatf("session %0d: S1 at 0x%08x sent", sid, base));
    if (first == null) return;

    // The peer's pure ACK of S1 only
    env.wait_cycles(ack_wait);
    partial_ack(sid, base + 32'(Mss));
    env.peer.suspend_acks(sid, 1'b0);
    wait_frame(sid, base + 32'(Mss), 200, after_first, second);
    check(second != null, $sformatf("session %0d: S2 at 0x%08x sent", sid, base + 32'(Mss)));
    expect_ok(send_tag, $sformatf("HOST_SEND of %0d bytes on session %0d", MessageLen, sid));
    if (second == null) return;
    while (env.mac_rx.backlog() > 0) env.wait_cycles(1);
    env.wait_cycles(10);
    ack = peer_ack_of(sid, base + 32'(Mss));
    check(ack != null, $sformatf("session %0d: the ACK of S1 reached the engine", sid));
    if (ack == null) return;
    ack_end = ack.last_beat_cycle;
    check(peer.induced.size() == 1, $sformatf("session %0d: the peer lost S2", sid));
    foreach (peer.induced[i]) env.keylog.induced(sid, peer.induced[i]);

    // The timeout resends S2 and the peer acknowledges it
    seen = after_first;
    wait_frame(sid, base + 32'(Mss), ResendLimit - int'(mz_now() - ack_end), seen, resent);
    if (resent == null) begin
      missed++;
      check(1'b0, $sformatf(
            "session %0d: ACK of S1 ending %0d cycles from S2's last beat: S2 not resent within %0d cycles of the ACK",
            sid,
            ack_end - second.last_beat_cycle,
            ResendLimit
            ));
    end else begin
      progress($sformatf(
               "session %0d: ACK of S1 ending %0d cycles from S2's last beat (S2 %0d cycles after S1): S2 resent %0d cycles after the ACK",
               sid,
               ack_end - second.last_beat_cycle,
               second.first_beat_cycle - first.last_beat_cycle,
               resent.first_beat_cycle - ack_end
               ));
      for (int i = 0; i < AckLimit && peer.rcv_nxt != base + 32'(MessageLen); i++)
      env.wait_cycles(1);
      check(peer.rcv_nxt == base + 32'(MessageLen), $sformatf(
            "session %0d: the peer holds every byte after the resend", sid));
    end
    wait_rx_idle();

    // The handback reports snd_una at the end of S2
    handback(sid, back_tag);
    expect_ok(back_tag, $sformatf("SESS_HANDBACK of session %0d", sid));
    wait_handback(sid, 2000, item);
    if (item != null)
      check(item.beats[0][95:64] == base + 32'(MessageLen), $sformatf(
            "session %0d: HANDBACK snd_una 0x%08x, expected 0x%08x (S2 acknowledged)",
            sid,
            item.beats[0][95:64],
            base + 32'(MessageLen)
            ));
  endtask

  task body();
    env.mac_tx.pace_enable = 1'b0;
    set_timers(TickCycles, RtoInit, RtoMin, RtoMax, Retries);
    for (int ack_wait = FirstWait; ack_wait <= LastWait; ack_wait++) begin
      point(ack_wait - FirstWait, ack_wait);
    end
    progress($sformatf("%0d of %0d ACK times left S2 unresent", missed, LastWait - FirstWait + 1));
    drain();
  endtask
endclass
