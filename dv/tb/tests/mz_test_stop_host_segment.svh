// RST from the peer in the middle of a TLS host message

class mz_test_stop_host_segment extends mz_tcp_test;
  localparam int Sid = 52;
  localparam int Length = 1024;
  localparam int Mss = 300;

  function new(mz_tb_env env);
    super.new(env, "stop_host_segment");
    watchdog_cycles = 400000;
  endfunction

  // Whole data frames of the session from a sequence number on, and their payload bytes
  function int sent_bytes(logic [31:0] first_seq, longint after);
    mz_frame_q frames = session_frames(Sid, 1'b1, after);
    int total = 0;
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      if (segment.seq - first_seq < 32'(Length + 22)) total += segment.payload.size();
    end
    return total;
  endfunction

  // HANDBACK event of the session after a cycle, or null
  function mz_event handback_after(longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_HANDBACK && int'(item.beats[0][21:16]) == Sid &&
          item.cycle > after)
        return item;
    end
    return null;
  endfunction

  task body();
    // Cycles to the RST, from the HOST_SEND in the first three rounds and from the end of the
    // message's first segment in the others
    int delays[] = '{0, 20, 60, 0, 10, 25, 40, 55, 70, 100, 115};
    int command_rounds = 3;
    longint worst = -1;
    int limit;
    // The guide (Handback) bounds the HANDBACK event after a RST by ceil(mss / 8) + 64
    // cycles, counted from the later of the RST's last beat, the last beat of a frame of the
    // session on the wire and the DDR write response of its last ring write. The later of
    // those is at most one whole segment frame of this session (header and mss payload at a
    // beat a cycle), its payload's ring lines and the testbench DDR's longest write response
    // after the RST, so the limit adds the three.
    int frame_beats = (54 + Mss + 7) / 8;
    int ring_lines = (Mss + 15) / 16 + 1;
    int stop_bound = (Mss + 7) / 8 + 64;
    limit = frame_beats + ring_lines + env.ddr.write_latency_max + stop_bound;

    foreach (delays[round]) begin
      mz_session_cfg cfg = new(Sid);
      logic [15:0] tag;
      logic [31:0] start_seq;
      longint unsigned record;
      longint message_cycle;
      longint rst_end;
      int rst_index;
      int partial;
      int segments_before;
      bit whole;
      mz_event handed;
      mz_event done;
      cfg.mss = Mss;
      cfg.rec_seq = 0;
      cfg.snd_nxt = 32'h5000_0000 + 32'(round) * 32'h0100_0000;
      // Each install has its own port and its own key log number
      cfg.local_port = 16'd41000 + 16'(round);
      cfg.sid = Sid + mz_pkg::CfgSessions * round;
      tls_session(cfg, 10 + round);
      cfg.sid = Sid;
      open_session(cfg);
      env.peer.suspend_acks(Sid, 1'b0);

      // A whole record first, so that the capture checks have one to open
      send_message(Sid, 1024, 100, round + 50, tag);
      expect_ok(tag, "HOST_SEND of a whole record");
      wait_rx_idle();
      start_seq = cfg.snd_nxt + 32'(100 + 22);
      record = cfg.rec_seq + 1;

      // The message starts, and the RST follows
      message_cycle = mz_now();
      segments_before = env.peer.by_sid(Sid).whole_segments;
      send_message(Sid, 2048, Length, round, tag);
      if (round >= command_rounds) wait_segments(Sid, segments_before + 1, 4000);
      env.wait_cycles(delays[round]);
      // A peer that resets acknowledges nothing after it
      rst_index = env.mac_rx.queued;
      env.peer.suspend_acks(Sid, 1'b1);
      env.peer.send_rst(Sid);
      handed = null;
      for (int i = 0; i < 4000 && handed == null; i++) begin
        env.wait_cycles(1);
        handed = handback_after(message_cycle);
      end
      check(handed != null, "HANDBACK after the RST");
      rst_end = rx_end_cycle(rst_index);
      wait_done(tag, done);
      env.wait_cycles(200);
      if (handed == null || done == null) continue;

      // Fields of the HANDBACK and the DONE against the frames that left
      partial = sent_bytes(start_seq, message_cycle);
      check(handed.beats[0][27:24] == 4'd1, "HANDBACK reason RST");
      // A message whose last segment left is complete: OK, and partial_bytes 0
      whole = partial == Length + 22;
      check(handed.beats[1][111:96] == (whole ? 16'd0 : 16'(partial)), $sformatf(
            "partial_bytes %0d with %0d bytes of the message sent", handed.beats[1][111:96], partial
            ));
      check(handed.beats[0][63:32] == start_seq + 32'(partial), "snd_nxt after the bytes sent");
      check(handed.beats[1][63:0] == record + ((partial > 0) ? 1 : 0), $sformatf(
            "rec_seq %0d with %0d bytes of the record sent", handed.beats[1][63:0], partial));
      if (whole)
        check(done.beats[0][47:40] == mz_pkg::ST_OK && done.beats[0][79:64] == 16'(Length),
              $sformatf(
              "HOST_SEND of a whole message completed with OK, saw status 0x%02x detail %0d",
              done.beats[0][47:40],
              done.beats[0][79:64]
              ));
      else
        check(
            done.beats[0][47:40] == mz_pkg::ST_HANDED_BACK && done.beats[0][79:64] == 16'(partial),
            $sformatf(
            "HOST_SEND completed with HANDED_BACK and %0d bytes sent, saw status 0x%02x detail %0d",
            partial,
            done.beats[0][47:40],
            done.beats[0][79:64]
            ));
      check(sent_bytes(start_seq, rst_end) <= Mss, "at most one segment starts after the RST");
      progress($sformatf(
               "RST %0d cycles after the %s: %0d bytes sent, HANDBACK %0d cycles after the RST",
               delays[round],
               (round < command_rounds) ? "HOST_SEND" : "first segment",
               partial,
               handed.cycle - rst_end
               ));
      if (handed.cycle - rst_end > worst) worst = handed.cycle - rst_end;
      drain();
    end
    if (worst >= 0)
      $display("FIGURE stop_handback_delay_cycles %0d cycles limit %0d", worst, limit);
    check(worst >= 0 && worst <= limit, $sformatf(
          "HANDBACK %0d cycles after the RST against %0d", worst, limit));
    drain();
    check_capture();
    // Every cut record ends its stream unfinished
    run_checker("check_tls.py", {
                env.run_name,
                ".pcap ",
                env.run_name,
                $sformatf(".keylog --allow-partial --min-records %0d", delays.size())
                });
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
