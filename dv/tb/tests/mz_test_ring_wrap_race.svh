// Resend across the ring wrap racing a timeout and a fire

class mz_test_ring_wrap_race extends mz_tcp_test;
  localparam int TickCycles = 100;
  localparam int RtoInit = 30;
  localparam int Sessions = 6;
  localparam int FirstSid = 56;

  function new(mz_tb_env env);
    super.new(env, "ring_wrap_race");
    watchdog_cycles = 400000;
  endfunction

  task body();
    int offsets[Sessions] = '{0, -60, -20, -5, 0, 30};
    longint rto_cycles = -1;
    set_timers(TickCycles, RtoInit, 10, 1000, 8);

    // Sessions with a 4 KiB ring whose first segment straddles the wrap
    for (int i = 0; i < Sessions; i++) begin
      mz_session_cfg cfg = new(FirstSid + i);
      cfg.mss = 1000;
      cfg.ring_log2 = 12;
      cfg.ring_base = 40'h00_8000_0000 + 40'(i) * 40'h1000;
      cfg.snd_nxt = 32'h5100_0000 + 32'(i) * 32'h0100_0000 + 32'd3500;
      cfg.ts_on = 1'b1;
      log_plain(cfg);
      open_session(cfg);
      load_order(FirstSid + i, FirstSid + i, 64);
      if (i > 0) arm_ok(FirstSid + i, FirstSid + i, 32'h00ab_0000 + 32'(i), 64'd100);
    end

    for (int i = 0; i < Sessions; i++) begin
      int sid = FirstSid + i;
      mz_peer_session peer = env.peer.by_sid(sid);
      logic [31:0] seq = env.model.snd_nxt_of(sid);
      logic [15:0] tag;
      mz_frame_q copies;
      longint sent;
      peer.drop_list.push_back(peer.data_segments);
      send_message(sid, 32768 + 1024 * i, 1000, i, tag);
      expect_ok(tag, "HOST_SEND across the ring wrap");
      copies = frames_at(sid, seq);
      sent   = copies.size() > 0 ? copies[0].first_valid_cycle : mz_now();

      // The first session times the resend, the others fire into it
      if (i == 0) begin
        for (int cycle = 0; cycle < 4 * RtoInit * TickCycles && copies.size() < 2; cycle++) begin
          env.wait_cycles(1);
          copies = frames_at(sid, seq);
        end
        check(copies.size() == 2, "the lost segment was resent on timeout");
        if (copies.size() == 2) rto_cycles = copies[1].first_valid_cycle - sent;
        progress($sformatf("resend %0d cycles after the first copy", rto_cycles));
        if (rto_cycles < 0) return;
      end else begin
        longint tick_cycle = sent + rto_cycles + offsets[i] - 12;
        while (mz_now() < tick_cycle) env.wait_cycles(1);
        progress($sformatf("session %0d: tick %0d cycles from the expected resend", sid, offsets[i]
                 ));
        tick(32'h00ab_0000 + 32'(i), 1'b1, 64'd50);
        wait_events(mz_pkg::EVT_FIRED, i, 5000);
      end
      for (int cycle = 0; cycle < 20000 && peer.rcv_nxt != env.model.snd_nxt_of(sid); cycle++)
      env.wait_cycles(1);
      check(peer.rcv_nxt == env.model.snd_nxt_of(sid) && peer.held.size() == 0, $sformatf(
            "session %0d: the peer holds the message and the fire", sid));
      copies = frames_at(sid, seq);
      check(copies.size() == 2, $sformatf("session %0d: one resend, %0d copies", sid, copies.size()
            ));
      if (copies.size() > 1) begin
        mz_frame_q fired = frames_at(sid, seq + 32'd1000);
        if (fired.size() > 0)
          progress($sformatf(
                   "session %0d: fire at %0d, resend at %0d cycles after the first copy",
                   sid,
                   fired[0].first_valid_cycle - sent,
                   copies[1].first_valid_cycle - sent
                   ));
      end
      env.keylog.induced(sid, seq);
    end
    check(env.scoreboard.resends == Sessions, $sformatf(
          "%0d resends, saw %0d", Sessions, env.scoreboard.resends));
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
