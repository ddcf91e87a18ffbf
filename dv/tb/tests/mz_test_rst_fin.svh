// RST window and FIN after a started message

class mz_test_rst_fin extends mz_tcp_test;
  function new(mz_tb_env env);
    super.new(env, "rst_fin");
    watchdog_cycles = 300000;
  endfunction

  // RST at an offset from rcv_nxt; the handback is checked by the model
  task reset_at(int sid, longint offset, bit in_window);
    mz_bytes_t empty;
    logic [31:0] seq = env.model.sessions[sid].rcv_nxt + 32'(offset);
    int rx_index = env.mac_rx.queued;
    mz_event handed;
    progress($sformatf("session %0d: RST at rcv_nxt + %0d", sid, offset));
    peer_segment(sid, TcpFlagRst | TcpFlagAck, seq, empty);
    wait_rx_idle();
    if (in_window) begin
      wait_handback(sid, 500, handed);
      if (handed != null)
        progress($sformatf(
                 "HANDBACK %0d cycles after the RST", handed.cycle - rx_end_cycle(rx_index)));
      check(handed != null && handed.cycle - rx_end_cycle(rx_index) <= 100,
            "HANDBACK within 100 cycles of the RST");
    end else check(handback_event(sid) == null, "RST outside the window ignored");
  endtask

  task body();
    mz_session_cfg early = new(47);
    mz_session_cfg edge_cfg = new(48);
    mz_session_cfg closing = new(49);
    logic [15:0] tag;
    longint window = longint'(512) << 7;
    mz_event handed;
    open_session(early);
    open_session(edge_cfg);
    closing.peer_wscale = 0;
    closing.peer_wnd = 16'd1500;
    closing.mss = 1000;
    closing.ts_on = 1'b1;
    open_session(closing);

    // RST inside the window, away from rcv_nxt; its ACK of the message and its new window
    // are not taken, so HANDBACK shows the message unacknowledged
    progress("RST inside the receive window");
    env.peer.send_data(47, pattern(120, 2));
    wait_rx_idle();
    env.peer.suspend_acks(47, 1'b1);
    send_message(47, 0, 300, 1, tag);
    expect_ok(tag, "HOST_SEND before the RST");
    wait_segments(47, 1, 3000);
    begin
      mz_peer_session peer = env.peer.by_sid(47);
      mz_event handed_early;
      peer.window_bytes = 4096;
      reset_at(47, 1000, 1'b1);
      handed_early = handback_event(47);
      if (handed_early != null)
        check(handed_early.beats[0][95:64] == early.snd_nxt,
              "HANDBACK snd_una leaves out the RST's acknowledgment");
    end

    // RST just outside both ends is ignored, then the last byte of the window counts
    progress("RST outside the receive window");
    reset_at(48, -1, 1'b0);
    reset_at(48, window, 1'b0);
    send_message(48, 1024, 200, 3, tag);
    expect_ok(tag, "HOST_SEND after ignored RSTs");
    reset_at(48, window - 1, 1'b1);

    // FIN after the first segment of a message the window holds back
    progress("FIN during a started message");
    env.peer.suspend_acks(49, 1'b1);
    send_message(49, 4096, 2400, 4, tag);
    wait_segments(49, 1, 3000);
    check(env.peer.by_sid(49).whole_segments == 1, "the window holds the second segment");
    env.peer.send_fin(49);
    expect_ok(tag, "HOST_SEND finished after the FIN");
    expect_drain_ack(49);
    env.wait_cycles(500);
    check(handback_event(49) == null, "no HANDBACK before the peer acknowledges the message");
    env.peer.suspend_acks(49, 1'b0);
    env.peer.flush_acks();
    wait_handback(49, 5000, handed);
    begin
      mz_frame_q last = frames_at(49, closing.snd_nxt + 2000);
      check(last.size() == 1 && handed != null && last[0].last_beat_cycle < handed.cycle,
            "HANDBACK after the last segment of the message");
    end
    check(env.peer.by_sid(49).rcv_nxt == closing.snd_nxt + 2400,
          "the whole message reached the peer");
    drain();
    check_capture();
  endtask
endclass
