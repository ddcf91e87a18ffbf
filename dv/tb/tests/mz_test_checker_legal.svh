// Legal traffic at the edges that the bound checkers cover

class mz_test_checker_legal extends mz_wire_test;
  function new(mz_tb_env env);
    super.new(env, "checker_legal");
    watchdog_cycles = 800000;
  endfunction

  // Host sends and fires while the sequence numbers cross 2^32 on a 4 KiB ring
  task ring_wrap();
    mz_session_cfg cfg = new(21);
    int sizes[$] = '{1, 2000, 2000, 1460, 333, 1999, 64, 1200, 1800, 17, 2000, 950, 1500, 2000};
    int offset = 0;
    logic [15:0] tag;
    cfg.snd_nxt = 32'hffff_f640;
    cfg.ring_log2 = 12;
    cfg.mss = 1460;
    log_plain(cfg);
    open_session(cfg);
    plain_template(90, 21, 100, 60000);
    arm_ok(210, 90, 32'h00c1_0021, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    foreach (sizes[i]) begin
      progress($sformatf(
               "host send of %0d bytes at snd_nxt 0x%08x", sizes[i], env.model.snd_nxt_of(21)));
      // The third message crosses 2^32 in its first segment, and its ACKs wait until the
      // fire behind it has left
      if (i == 2) env.peer.suspend_acks(21, 1'b1);
      send_message(21, offset, sizes[i], i, tag);
      expect_ok(tag, $sformatf("HOST_SEND of %0d bytes", sizes[i]));
      offset = (offset + 2048) % 16384;

      // Fire right behind the message
      send_tick(make_tick(32'h00c1_0021, 64'd1));
      wait_events(mz_pkg::EVT_FIRED, i + 1, 4000);
      if (i == 2) begin
        env.peer.suspend_acks(21, 1'b0);
        env.peer.send_ack(env.peer.by_sid(21));
      end
    end
    drain();
    check(env.peer.by_sid(21).rcv_nxt == env.model.snd_nxt_of(21), $sformatf(
          "the peer holds every byte up to 0x%08x", env.model.snd_nxt_of(21)));
    check(fires_of(210) == sizes.size(), $sformatf("%0d fires of %0d", fires_of(210), sizes.size()
          ));
    check_capture();
  endtask

  // A TLS message held on its descriptors, one segment lost, then slow partial ACKs
  task tls_resend();
    mz_session_cfg cfg = new(22);
    mz_peer_session peer;
    int message_len = 60 * 64 - 22;
    logic [15:0] tag;
    logic [31:0] lost_seq;
    cfg.rec_seq = 0;
    tls_session(cfg, 2);
    cfg.mss = 64;
    cfg.cwnd_floor = 255;
    cfg.peer_wscale = 4;
    cfg.peer_wnd = 16'hffff;
    cfg.ring_log2 = 16;
    open_session(cfg);
    peer = env.peer.by_sid(22);
    recovery_round(cfg, message_len, 60 * 64, 95, 115, tag);
    expect_ok(tag, "HOST_SEND of the TLS message");
    drain();
    check(peer.rcv_nxt == env.model.snd_nxt_of(22), "the peer holds the whole record");
    check_capture();
    check_records(1'b0);
  endtask

  // A frame for no session, too long for the beats field of its event
  task raw_long();
    int lengths[2] = '{4064, 4070};
    foreach (lengths[n]) begin
      mz_bytes_t payload;
      mz_bytes_t frame;
      int earlier = count_events(mz_pkg::EVT_RX_RAW);
      mz_event item;
      for (int i = 0; i < lengths[n] - 54; i++) payload.push_back(8'(i * 13 + n));
      frame = mz_build_frame(
          48'h02_00_00_00_10_3f,
          48'h02_00_00_00_77_01,
          1'b0,
          16'h0,
          8'h00,
          16'h4242,
          8'd64,
          32'h0a09_0402,
          32'h0a01_0099,
          16'd443,
          16'd51000,
          32'h1234_0000,
          32'h0,
          TcpFlagAck | TcpFlagPsh,
          16'd512,
          1'b0,
          32'h0,
          32'h0,
          payload
      );
      check(frame.size() == lengths[n], $sformatf("frame of %0d bytes", frame.size()));
      progress($sformatf("frame of %0d bytes for no session", frame.size()));
      env.mac_rx.send(frame);
      wait_events(mz_pkg::EVT_RX_RAW, earlier + 1, 3000);
      foreach (env.host.event_log[i])
      if (env.host.event_log[i].etype == mz_pkg::EVT_RX_RAW) item = env.host.event_log[i];
      if (item != null) begin
        check(item.payload == frame, $sformatf("RX_RAW carries the %0d-byte frame", frame.size()));
        check(item.beats.size() == 1 + (frame.size() + 15) / 16, $sformatf(
              "RX_RAW of %0d beats", item.beats.size()));
      end
    end
  endtask

  task body();
    case (part)
      "ring_wrap": ring_wrap();
      "tls_resend": tls_resend();
      "raw_long": raw_long();
      default: check(1'b0, $sformatf("unknown part '%s'", part));
    endcase
  endtask
endclass
