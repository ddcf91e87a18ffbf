// RST while host segments are queued, staged and being staged

class mz_test_stop_queued_segments extends mz_tcp_test;
  localparam int Sid = 44;
  localparam int Length = 1500;
  localparam int Mss = 200;
  // Cycles that the port stays held after the RST in the held rounds
  localparam int HoldAfterRst = 100;

  function new(mz_tb_env env);
    super.new(env, "stop_queued_segments");
    watchdog_cycles = 600000;
  endfunction

  function int record_bytes(bit tls);
    return tls ? Length + 22 : Length;
  endfunction

  // Whole data frames of the message, from its first sequence number on
  function mz_frame_q message_frames(logic [31:0] first_seq, bit tls, longint after);
    mz_frame_q found;
    mz_frame_q frames = session_frames(Sid, 1'b1, after);
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      if (segment.seq - first_seq < 32'(record_bytes(tls))) found.push_back(frames[i]);
    end
    return found;
  endfunction

  // Every frame of the session on the wire after a cycle, whole or aborted
  function mz_frame_q all_frames(longint after);
    mz_frame_q found;
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.first_valid_cycle <= after) continue;
      if (of_session(mz_parse_frame(frame.data), Sid)) found.push_back(frame);
    end
    return found;
  endfunction

  function mz_event handback_after(longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_HANDBACK && int'(item.beats[0][21:16]) == Sid &&
          item.cycle > after)
        return item;
    end
    return null;
  endfunction

  // One install, a whole message, then a message cut by a RST. With held set the port holds
  // every frame before its first beat from the cut message's start until HoldAfterRst cycles
  // after the RST. Timed from the first offered frame, the RST finds the first segment on the
  // wire, the second in the frame builder staged or being staged, and the rest waiting in
  // the session unit. Timed from the HOST_SEND, it finds the first segments on their way to
  // the frame builder or being staged there with nothing on the wire.
  task cut_round(int round, bit tls, bit held, bit from_command, int delay,
                 inout longint worst_margin, inout bit margin_seen);
    mz_session_cfg cfg = new(Sid);
    mz_start_gate gate = new();
    logic [15:0] tag;
    logic [31:0] start_seq;
    longint unsigned record;
    longint message_cycle;
    longint rst_end;
    longint reference;
    longint limit;
    int rst_index;
    int partial;
    bit whole;
    mz_event handed;
    mz_event done;
    mz_frame_q session_after;
    mz_frame_q cut_frames;
    string what = $sformatf(
        "%s round %0d (%s, RST %0d cycles after the %s)",
        tls ? "TLS" : "plain",
        round,
        held ? "port held" : "port open",
        delay,
        from_command ? "HOST_SEND" : "first offer"
    );
    // The guide (Handback) bounds the HANDBACK after a RST by ceil(mss / 8) + 64 cycles from
    // the later of the RST's last beat, the last beat of the session's frame on the wire and
    // the DDR write response of its last ring write. The test does not see the write
    // response, so it allows the frame's ring lines and the testbench DDR's longest write
    // latency after the frame's last beat.
    int ring_lines = (Mss + 15) / 16 + 1;
    int stop_bound = (Mss + 7) / 8 + 64;
    // The 64 cycles of that bound include the path from the receive port to the frame
    // builder, so no frame of the session is first offered later than 64 cycles after the
    // RST's last beat.
    int path_bound = 64;

    cfg.mss = Mss;
    cfg.rec_seq = 0;
    cfg.snd_nxt = 32'h6000_0000 + 32'(round) * 32'h0100_0000;
    cfg.local_port = 16'd42000 + 16'(round);
    cfg.sid = Sid + mz_pkg::CfgSessions * round;
    if (tls) tls_session(cfg, 30 + round);
    else begin
      cfg.mode = mz_pkg::MODE_TCP;
      log_plain(cfg);
    end
    cfg.sid = Sid;
    open_session(cfg);
    env.peer.suspend_acks(Sid, 1'b0);

    // A whole message first, so that the capture checks have a record to open
    send_message(Sid, 4096, 100, round + 50, tag);
    expect_ok(tag, $sformatf("%s: HOST_SEND of a whole message", what));
    wait_rx_idle();
    start_seq = cfg.snd_nxt + 32'(tls ? 122 : 100);
    record = cfg.rec_seq + 1;

    // The message starts, and the RST follows the HOST_SEND or the first offered frame
    env.mac_tx.hold_policy = gate;
    gate.closed = held;
    message_cycle = mz_now();
    send_message(Sid, 8192, Length, round, tag);
    if (!from_command) begin
      for (int i = 0; i < 4000 && !env.mac_tx.vif.tvalid; i++) env.wait_cycles(1);
      check(env.mac_tx.vif.tvalid, $sformatf("%s: first segment offered", what));
    end
    env.wait_cycles(delay);
    rst_index = env.mac_rx.queued;
    env.peer.suspend_acks(Sid, 1'b1);
    env.peer.send_rst(Sid);
    rst_end = -1;
    for (int i = 0; i < 2000 && rst_end < 0; i++) begin
      env.wait_cycles(1);
      rst_end = rx_end_cycle(rst_index);
    end
    check(rst_end >= 0, $sformatf("%s: RST taken by the engine", what));
    while (mz_now() < rst_end + HoldAfterRst) env.wait_cycles(1);
    gate.closed = 1'b0;

    handed = null;
    for (int i = 0; i < 4000 && handed == null; i++) begin
      env.wait_cycles(1);
      handed = handback_after(message_cycle);
    end
    check(handed != null, $sformatf("%s: HANDBACK after the RST", what));
    wait_done(tag, done);
    env.wait_cycles(200);
    env.mac_tx.hold_policy = null;
    if (handed == null || done == null || rst_end < 0) return;

    // No frame of the session after the stop has reached the frame builder, none after the
    // HANDBACK, and none aborted
    session_after = all_frames(message_cycle);
    reference = rst_end;
    foreach (session_after[i]) begin
      mz_frame frame = session_after[i];
      check(!frame.aborted, $sformatf("%s: frame at %0d left whole", what, frame.first_valid_cycle
            ));
      check(frame.first_valid_cycle <= rst_end + path_bound, $sformatf(
            "%s: frame first offered at %0d, %0d cycles after the RST's last beat (at most %0d)",
            what,
            frame.first_valid_cycle,
            frame.first_valid_cycle - rst_end,
            path_bound
            ));
      check(
          frame.first_valid_cycle < handed.cycle, $sformatf(
          "%s: frame at %0d before the HANDBACK at %0d", what, frame.first_valid_cycle, handed.cycle
          ));
      if (frame.last_beat_cycle + ring_lines + env.ddr.write_latency_max > reference)
        reference = frame.last_beat_cycle + ring_lines + env.ddr.write_latency_max;
    end
    limit = reference + stop_bound;
    check(handed.cycle <= limit, $sformatf(
          "%s: HANDBACK at %0d, %0d cycles after the RST, against %0d",
          what,
          handed.cycle,
          handed.cycle - rst_end,
          limit - rst_end
          ));
    if (!margin_seen || limit - handed.cycle < worst_margin) worst_margin = limit - handed.cycle;
    margin_seen = 1'b1;

    // Held port: only the segment on the wire at the stop leaves, and none when the port was
    // idle
    cut_frames = message_frames(start_seq, tls, message_cycle);
    partial = 0;
    foreach (cut_frames[i]) partial += mz_parse_frame(cut_frames[i].data).payload.size();
    if (held && from_command)
      check(cut_frames.size() <= 1 && partial == Mss * cut_frames.size(), $sformatf(
            "%s: at most the held segment left, saw %0d frames and %0d bytes",
            what,
            cut_frames.size(),
            partial
            ));
    if (held && !from_command)
      check(cut_frames.size() == 1 && partial == Mss, $sformatf(
            "%s: only the held segment left, saw %0d frames and %0d bytes",
            what,
            cut_frames.size(),
            partial
            ));

    // HANDBACK and DONE against the frames that left
    whole = partial == record_bytes(tls);
    check(handed.beats[0][27:24] == 4'd1, $sformatf("%s: HANDBACK reason RST", what));
    check(handed.beats[1][111:96] == (whole ? 16'd0 : 16'(partial)), $sformatf(
          "%s: partial_bytes %0d with %0d bytes sent", what, handed.beats[1][111:96], partial));
    check(handed.beats[0][63:32] == start_seq + 32'(partial), $sformatf(
          "%s: snd_nxt after the bytes sent", what));
    if (tls)
      check(handed.beats[1][63:0] == record + ((partial > 0) ? 1 : 0), $sformatf(
            "%s: rec_seq %0d with %0d bytes sent", what, handed.beats[1][63:0], partial));
    if (whole) check(done.beats[0][47:40] == mz_pkg::ST_OK, $sformatf("%s: HOST_SEND OK", what));
    else
      check(done.beats[0][47:40] == mz_pkg::ST_HANDED_BACK && done.beats[0][79:64] == 16'(partial),
            $sformatf(
            "%s: HOST_SEND completed with HANDED_BACK and %0d bytes, saw status 0x%02x detail %0d",
            what,
            partial,
            done.beats[0][47:40],
            done.beats[0][79:64]
            ));
    progress($sformatf(
             "%s: %0d of %0d bytes sent, HANDBACK %0d cycles after the RST, %0d before its limit",
             what,
             partial,
             record_bytes(
                 tls
             ),
             handed.cycle - rst_end,
             limit - handed.cycle
             ));
    drain();
  endtask

  task body();
    // Cycles from the first offered frame of the message to the RST. A TLS segment of 200
    // bytes is staged in about 60 cycles, so the held rounds find the second segment waiting,
    // being sealed and staged.
    int held_delays[] = '{0, 8, 16, 24, 32, 48, 64, 96};
    int open_delays[] = '{4, 30, 70};
    // Cycles from the HOST_SEND to the RST, which reaches the engine about 8 cycles later
    int command_delays[] = '{0, 6, 12, 18, 24, 30, 36, 42, 48, 56};
    longint worst_margin = 0;
    bit margin_seen = 1'b0;
    int round = 0;
    for (int mode = 0; mode < 2; mode++) begin
      foreach (held_delays[i]) begin
        cut_round(round, mode == 0, 1'b1, 1'b0, held_delays[i], worst_margin, margin_seen);
        round++;
      end
      foreach (open_delays[i]) begin
        cut_round(round, mode == 0, 1'b0, 1'b0, open_delays[i], worst_margin, margin_seen);
        round++;
      end
      foreach (command_delays[i]) begin
        cut_round(round, mode == 0, 1'b1, 1'b1, command_delays[i], worst_margin, margin_seen);
        round++;
      end
    end
    if (margin_seen)
      $display("FIGURE stop_queued_handback_margin_cycles %0d cycles limit >=0", worst_margin);
    check(margin_seen && worst_margin >= 0, "every HANDBACK within the guide's bound");
    drain();
    check_capture();
    run_checker("check_tls.py", {
                env.run_name,
                ".pcap ",
                env.run_name,
                $sformatf(".keylog --allow-partial --min-records %0d", held_delays.size())
                });
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
