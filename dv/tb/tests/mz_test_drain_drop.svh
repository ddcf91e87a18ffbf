// Handback drain of a message that loses a segment

class mz_test_drain_drop extends mz_recovery_test;
  localparam int TickCycles = 100;
  localparam int Mss = 500;

  function new(mz_tb_env env);
    super.new(env, "drain_drop");
    watchdog_cycles = 600000;
  endfunction

  // SESS_HANDBACK while a message held by the window is started and loses one segment
  task drain_one(int sid, int window_segments, int segments, int drop, string how);
    mz_session_cfg cfg = new(sid);
    mz_peer_session peer;
    logic [15:0] send_tag;
    logic [15:0] back_tag;
    logic [31:0] start;
    logic [31:0] lost;
    mz_pkg::cmd_handback_t word = '0;
    mz_event handed;
    mz_event sent;
    mz_event back;
    mz_frame_q copies;
    longint asked;
    cfg.mss = Mss;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(window_segments * Mss);
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(sid);
    progress($sformatf(
             "session %0d: %0d segments, window of %0d, segment %0d lost, %s",
             sid,
             segments,
             window_segments,
             drop,
             how
             ));

    // Start the message, then ask for the session back
    peer.drop_list.push_back(peer.data_segments + drop);
    start = env.model.snd_nxt_of(sid);
    send_message(sid, 0, segments * Mss, sid, send_tag);
    wait_segments(sid, 1, 5000);
    back_tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_SESS_HANDBACK;
    word.words = 8'd1;
    word.tag = back_tag;
    word.sid = 6'(sid);
    asked = mz_now();
    env.host.command({word});
    env.model.expect_done(word, mz_pkg::ST_OK, '0, '0, "SESS_HANDBACK");
    env.scoreboard.flush();

    // The message finishes, its lost segment resent, and the peer acknowledges all of it
    // before the HANDBACK event
    wait_handback(sid, 100000, handed);
    sent = done_of(send_tag);
    check(sent != null && sent.beats[0][47:40] == 8'h00, $sformatf(
          "session %0d: HOST_SEND completes with OK", sid));
    check(sent != null && handed != null && event_index(sent) < event_index(handed), $sformatf(
          "session %0d: HOST_SEND completes before HANDBACK", sid));
    check(peer.induced.size() > 0, $sformatf("session %0d: a segment was lost", sid));
    if (peer.induced.size() > 0) begin
      lost = peer.induced[$];
      env.keylog.induced(sid, lost);
      copies = frames_at(sid, lost);
      check(copies.size() == 2, $sformatf(
            "session %0d: segment 0x%08x sent %0d times, expected twice", sid, lost, copies.size()
            ));
      if (copies.size() == 2 && handed != null) begin
        progress($sformatf(
                 "session %0d: handback asked at %0d, resend at %0d, HANDBACK at %0d",
                 sid,
                 asked,
                 copies[1].first_valid_cycle,
                 handed.cycle
                 ));
        check(copies[1].first_valid_cycle > asked, $sformatf(
              "session %0d: the resend comes while the handback drains", sid));
      end
      if (copies.size() == 2 && handed != null)
        check(copies[1].last_beat_cycle < handed.cycle, $sformatf(
              "session %0d: resend at cycle %0d before HANDBACK at cycle %0d",
              sid,
              copies[1].last_beat_cycle,
              handed.cycle
              ));
    end
    for (int i = 0; i < 5000 && peer.rcv_nxt != env.model.snd_nxt_of(sid); i++) env.wait_cycles(1);
    check_stream(sid, $sformatf("session %0d drained", sid));

    // HANDBACK state as the model holds it
    if (handed != null) begin
      env.model.expect_handback(sid, mz_pkg::HB_HOST, 0);
      env.scoreboard.flush();
    end
    wait_done(back_tag, back);
    check(back != null && handed != null && event_index(back) > event_index(handed), $sformatf(
          "session %0d: SESS_HANDBACK completes after the HANDBACK event", sid));
    env.wait_cycles(2000);
    if (handed != null)
      check(session_frames(sid, 1'b1, handed.cycle).size() == 0, $sformatf(
            "session %0d: no data after the HANDBACK", sid));
  endtask

  task body();
    set_timers(TickCycles, 60, 40, 1000, 8);

    // Four segments in flight give three duplicate ACKs, three only two
    drain_one(32, 4, 12, 3, "fast retransmit");
    drain_one(33, 3, 8, 2, "timeout");
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
