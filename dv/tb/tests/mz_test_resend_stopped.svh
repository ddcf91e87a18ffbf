// Resends of stopped sessions

class mz_test_resend_stopped extends mz_tcp_test;
  // A read this slow is still in DDR when the RST has stopped its session
  localparam int SlowRead = 800;
  localparam int TickCycles = 100;
  localparam int RtoInit = 40;
  localparam int RtoMin = 30;
  localparam int RtoMax = 150;
  // The timeout falls on a timer tick, and its resend follows within the 220 cycles of a fast
  // retransmit
  localparam int Slack = 2 * TickCycles + 400;

  function new(mz_tb_env env);
    super.new(env, "resend_stopped");
    watchdog_cycles = 300000;
  endfunction

  // Lose a segment, then reset the session while the read of its fast retransmit waits in DDR
  task stop_during_read(int sid, int offset);
    mz_peer_session peer = env.peer.by_sid(sid);
    int dup_before = peer.dup_ack_frames.size();
    int reads_before = env.ddr.reads_accepted;
    int lost_before = peer.induced.size();
    logic [15:0] tag;
    logic [31:0] lost_seq;
    mz_event handed;

    // Send the message with its second segment lost
    progress($sformatf(
             "session %0d: message loses a segment, DDR reads %0d cycles late", sid, SlowRead));
    env.ddr.set_read_latency(SlowRead, SlowRead);
    peer.drop_list.push_back(peer.data_segments + 1);
    send_message(sid, offset, 6000, sid, tag);
    expect_ok(tag, $sformatf("HOST_SEND of 6,000 bytes on session %0d", sid));

    // Wait for the third duplicate ACK and the read it starts
    for (int i = 0; i < 20000 && peer.dup_ack_frames.size() < dup_before + 3; i++)
      env.wait_cycles(1);
    check(peer.dup_ack_frames.size() >= dup_before + 3, $sformatf(
          "session %0d: three duplicate ACKs", sid));
    for (int i = 0; i < 2000 && env.ddr.reads_accepted == reads_before; i++) env.wait_cycles(1);
    check(env.ddr.reads_accepted > reads_before, $sformatf(
          "session %0d: the resend read reached DDR", sid));
    check(peer.induced.size() == lost_before + 1, $sformatf("session %0d: one segment lost", sid));
    if (peer.induced.size() == lost_before + 1) begin
      lost_seq = peer.induced[$];
      env.keylog.induced(sid, lost_seq);
    end

    // Reset the session before the read returns
    progress($sformatf("session %0d: RST while the resend read is in DDR", sid));
    env.peer.suspend_acks(sid, 1'b1);
    env.peer.send_rst(sid);
    wait_handback(sid, SlowRead + 3000, handed);
    env.wait_cycles(SlowRead);
    check(frames_at(sid, lost_seq).size() == 1, $sformatf(
          "session %0d: the lost segment was not sent again after the RST", sid));
  endtask

  // Hold the ACKs of one segment; its first resend is due RTO_INIT after it was sent
  task timeout_resend(int sid, int offset);
    logic [15:0] tag;
    logic [31:0] seq;
    mz_frame_q copies;
    longint gap;
    progress($sformatf("session %0d: segment unacknowledged until its timeout", sid));
    env.peer.suspend_acks(sid, 1'b1);
    seq = env.model.snd_nxt_of(sid);
    send_message(sid, offset, 400, sid, tag);
    expect_ok(tag, $sformatf("HOST_SEND of 400 bytes on session %0d", sid));
    for (int i = 0; i < 2 * RtoInit * TickCycles && frames_at(sid, seq).size() < 2; i++)
      env.wait_cycles(1);
    copies = frames_at(sid, seq);
    check(copies.size() >= 2, $sformatf("session %0d: the segment is resent", sid));
    if (copies.size() < 2) return;
    env.keylog.induced(sid, seq);
    gap = copies[1].first_valid_cycle - copies[0].first_valid_cycle;
    progress($sformatf("session %0d: first resend after %0d cycles", sid, gap));
    check(gap >= RtoInit * TickCycles - Slack && gap <= RtoInit * TickCycles + Slack, $sformatf(
          "session %0d: first resend after %0d cycles, expected %0d", sid, gap, RtoInit * TickCycles
          ));
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(env.peer.by_sid(sid));
    wait_rx_idle();
  endtask

  task body();
    mz_session_cfg first = new(50);
    mz_session_cfg second = new(51);
    mz_session_cfg third = new(52);
    mz_session_cfg fourth = new(53);
    longint delay;
    first.mss  = 1000;
    second.mss = 1000;
    third.mss  = 1000;
    log_plain(first);
    log_plain(second);
    log_plain(third);
    log_plain(fourth);
    set_timers(TickCycles, RtoInit, RtoMin, RtoMax, 8);
    open_session(first);
    open_session(second);
    open_session(third);
    open_session(fourth);

    // Stop two sessions, one after the other, with a resend each on its way
    stop_during_read(50, 0);
    stop_during_read(51, 8192);

    // The fast retransmit of a live session is due 220 cycles after the third duplicate ACK
    env.ddr.set_read_latency(100, 160);
    lose_one(52, 16384, 6000, 1, 52, delay);
    check(delay >= 0 && delay <= 220, $sformatf(
          "session 52: resend %0d cycles after the third duplicate ACK, limit 220", delay));
    if (delay >= 0) $display("FIGURE fast_retransmit_cycles %0d cycles limit 220", delay);

    // So is a timeout resend after its RTO
    timeout_resend(53, 24576);
    check(env.scoreboard.resends == 2, $sformatf("two resends, saw %0d", env.scoreboard.resends));
    drain();
    check_capture();
  endtask
endclass
