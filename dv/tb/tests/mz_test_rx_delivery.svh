// Receive delivery, drops and counters

class mz_test_rx_delivery extends mz_tcp_test;
  localparam int Sid = 40;
  localparam int EventFifoBeats = 512;
  // Two beats for each of the 40 hits and 8 queued fires that can be in flight
  localparam int FireReserveBeats = 96;

  function new(mz_tb_env env);
    super.new(env, "rx_delivery");
    watchdog_cycles = 300000;
  endfunction

  function mz_bytes_t stranger_frame(mz_session_cfg cfg, logic [15:0] port);
    return mz_build_frame(
        cfg.local_mac,
        cfg.peer_mac,
        1'b0,
        16'h0,
        8'h0,
        16'h0321,
        8'd64,
        cfg.peer_ip,
        cfg.local_ip,
        cfg.peer_port,
        port,
        32'h5000_0000,
        32'h0,
        TcpFlagAck | TcpFlagPsh,
        16'd1000,
        1'b0,
        32'h0,
        32'h0,
        pattern(
            33, 5)
    );
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    int sizes[5] = '{1, 17, 400, 1000, 1460};
    int value;
    int rx_before;
    logic [31:0] hole;
    mz_bytes_t frame;
    cfg.ts_on = 1'b1;
    open_session(cfg);
    peer = env.peer.by_sid(Sid);

    // Deliver in-order payload of several sizes
    progress("in-order payload");
    foreach (sizes[i]) env.peer.send_data(Sid, pattern(sizes[i], i));
    wait_events(mz_pkg::EVT_RX, 5, 5000);

    // Send the second half of a gap first
    progress("out-of-order segment");
    hole = peer.snd_nxt;
    rx_before = env.mac_rx.queued;
    env.peer.send_data_at(Sid, hole + 100, pattern(200, 9));
    wait_rx_idle();
    begin
      longint arrived = rx_end_cycle(rx_before);
      mz_frame_q acks = session_frames(Sid, 1'b0, arrived);
      longint delay = -1;
      foreach (acks[i]) begin
        if (delay < 0 && mz_parse_frame(acks[i].data).ack == hole)
          delay = acks[i].first_valid_cycle - arrived;
      end
      check(delay >= 0 && delay <= 200, $sformatf(
            "duplicate ACK for 0x%08x %0d cycles after the out-of-order segment", hole, delay));
      progress($sformatf("duplicate ACK %0d cycles after the segment", delay));
    end
    check(count_events(mz_pkg::EVT_RX) == 5, "out-of-order payload not delivered");
    env.peer.send_data(Sid, pattern(100, 8));
    env.peer.send_data(Sid, pattern(200, 9));
    wait_events(mz_pkg::EVT_RX, 7, 5000);
    read_stat(12'h124, value);
    check(value == 1, $sformatf("RX_OOO reads %0d, expected 1", value));

    // Frames of no session go to the host whole
    progress("frames for no session");
    frame = pattern(60, 11);
    frame[12] = 8'h08;
    frame[13] = 8'h06;
    env.mac_rx.send(frame);
    env.mac_rx.send(stranger_frame(cfg, 16'd1234));
    frame = stranger_frame(cfg, 16'd1235);
    frame[23] = 8'd17;
    mz_put_be(frame, 24, 2, 16'h0000);
    mz_put_be(frame, 24, 2, mz_ip_checksum(frame, 14));
    env.mac_rx.send(frame);
    wait_events(mz_pkg::EVT_RX_RAW, 3, 5000);
    read_stat(12'h128, value);
    check(value == 3, $sformatf("RX_RAW reads %0d, expected 3", value));

    // Drop bad checksums and frames flagged by the MAC
    progress("checksum errors and tuser");
    rx_before = count_events(mz_pkg::EVT_RX) + count_events(mz_pkg::EVT_RX_RAW);
    frame = env.peer.make_frame(peer, TcpFlagAck | TcpFlagPsh, pattern(64, 1), peer.snd_nxt);
    frame[24] ^= 8'h40;
    env.mac_rx.send(frame, 1'b0, 1'b1);
    frame = env.peer.make_frame(peer, TcpFlagAck | TcpFlagPsh, pattern(64, 2), peer.snd_nxt);
    frame[frame.size()-3] ^= 8'h01;
    env.mac_rx.send(frame, 1'b0, 1'b1);
    frame = env.peer.make_frame(peer, TcpFlagAck | TcpFlagPsh, pattern(64, 3), peer.snd_nxt);
    env.mac_rx.send(frame, 1'b1);
    frame = stranger_frame(cfg, 16'd1236);
    frame[25] ^= 8'h10;
    env.mac_rx.send(frame, 1'b0, 1'b1);
    wait_rx_idle();
    check(count_events(mz_pkg::EVT_RX) + count_events(mz_pkg::EVT_RX_RAW) == rx_before,
          "no event for a dropped frame");
    read_stat(12'h11c, value);
    check(value == 4, $sformatf("RX_BAD_CSUM reads %0d, expected 4", value));
    read_stat(12'h118, value);
    progress($sformatf("RX_FRAMES reads %0d", value));
    check(value == 15, $sformatf("RX_FRAMES reads %0d, expected 15 with the 4 dropped", value));

    // Fill the event FIFO until the engine drops in-order payload
    progress("payload without event room");
    env.host.evt_stop = 1'b1;
    env.peer.suspend_acks(Sid, 1'b1);
    env.wait_cycles(20);
    begin
      int room_before;
      int room_after;
      logic [31:0] seq;
      logic [31:0] dropped_ts;
      logic [15:0] tag;
      bit dropped = 1'b0;
      int dropped_index = -1;
      for (int i = 0; i < 12 && !dropped; i++) begin
        read_stat(12'h120, room_before);
        seq = peer.snd_nxt;
        env.peer.send_data(Sid, pattern(1400, 20 + i));
        wait_rx_idle();
        read_stat(12'h120, room_after);
        if (room_after == room_before + 1) begin
          dropped = 1'b1;
          env.model.rx_retract(Sid, seq);
          peer.snd_nxt  = seq;
          dropped_index = i;
          progress($sformatf("segment %0d dropped for room", i));
        end
      end
      check(dropped, "an in-order payload was dropped while the event FIFO was full");
      check(dropped_index == (EventFifoBeats - FireReserveBeats) / (1 + (1400 + 15) / 16),
            $sformatf(
            "segment %0d dropped, expected the first that passes the fire reserve", dropped_index));

      // The engine sends 20 bytes, then a dropped segment acknowledges them
      send_message(Sid, 4096, 20, 7, tag);
      wait_segments(Sid, 1, 3000);
      env.model.rx_no_room[Sid] = 1'b1;
      read_stat(12'h120, room_before);
      peer.window_bytes = 40000;
      env.peer.send_data(Sid, pattern(1400, 40));
      dropped_ts   = peer.ts_clock;
      peer.snd_nxt = seq;
      wait_rx_idle();
      read_stat(12'h120, room_after);
      check(room_after == room_before + 1, $sformatf(
            "RX_NO_ROOM went from %0d to %0d", room_before, room_after));
      env.model.rx_no_room[Sid] = 1'b0;

      // The next frame of the engine echoes the timestamp of the dropped segment
      send_message(Sid, 4096 + 64, 10, 8, tag);
      wait_segments(Sid, 2, 3000);
      begin
        mz_frame_q frames = session_frames(Sid, 1'b1);
        mz_segment last = mz_parse_frame(frames[$].data);
        check(last.ts_present && last.ts_ecr == dropped_ts, $sformatf(
              "TSecr 0x%08x after the dropped segment, expected 0x%08x", last.ts_ecr, dropped_ts));
        check(last.ack == seq, $sformatf(
              "ACK 0x%08x does not cover dropped data, expected 0x%08x", last.ack, seq));
      end
    end
    env.host.evt_stop = 1'b0;
    env.wait_cycles(2000);

    // Handback reports the window, acknowledgment and timestamp taken from the dropped segment
    progress("handback after the drop");
    begin
      logic [15:0] tag;
      handback(Sid, tag);
      expect_ok(tag, "SESS_HANDBACK");
    end
    drain();
    check_capture();
  endtask
endclass
