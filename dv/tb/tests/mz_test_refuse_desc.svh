// Fires refused for lack of a segment descriptor, then let through by an ACK

class mz_test_refuse_desc extends mz_race_test;
  // A fire passes the descriptor check with at most 29 of the 32 descriptors in use, because
  // three are kept for frames issued and not yet committed (the interface guide,
  // Retransmission). One fire at a time therefore leaves 30 segments unacknowledged.
  localparam int DescReserve = 3;
  localparam int FiresToFull = mz_pkg::CfgDescPerSession - DescReserve + 1;
  // Offsets of the tick's last beat after the last beat of the ACK that frees a descriptor
  localparam int FirstOffset = -6;
  localparam int LastOffset = 16;

  // Outcome of each swept tick by session and offset: 1 fired, 0 refused with DESC
  int sweep[int][int];

  function new(mz_tb_env env);
    super.new(env, "refuse_desc");
    watchdog_cycles = 600000;
  endfunction

  // Fire once and wait for the outcome
  task hit(logic [31:0] instr);
    send_tick(make_tick(instr, 64'd1));
    env.wait_cycles(150);
  endtask

  // Acknowledge a session's bytes up to a sequence number and return the ACK's last beat
  task ack_up_to(int sid, logic [31:0] ack, output longint last_beat);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] received = peer.rcv_nxt;
    int index = env.mac_rx.queued;
    peer.rcv_nxt = ack;
    env.peer.send_ack(peer);
    peer.rcv_nxt = received;
    last_beat = -1;
    for (int i = 0; i < 2000 && last_beat < 0; i++) begin
      env.wait_cycles(1);
      last_beat = rx_end_cycle(index);
    end
    check(last_beat >= 0, $sformatf("session %0d: ACK of 0x%08x sent", sid, ack));
  endtask

  // Last beat of the refused frame of a session after a cycle, or -1 when none started
  function int aborted_beat(int sid, longint after);
    mz_frame_q frames = frames_since(sid, after);
    foreach (frames[i]) if (frames[i].aborted) return (frames[i].size() - 1) / 8;
    return -1;
  endfunction

  // Every descriptor in use, then an ACK of the oldest segment and a tick a chosen number
  // of cycles after the ACK's last beat. The guide gives no delay from an ACK to the
  // descriptor check, so the wire decides between DESC and FIRED and the model replays the
  // tick with that decision.
  task ack_race(mz_session_cfg cfg, int trg, logic [31:0] instr, int offset);
    int sid = cfg.sid;
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] received = peer.rcv_nxt;
    logic [31:0] ack = env.model.sessions[sid].segment_ends[0];
    int index = env.mac_rx.queued;
    mz_tick late = make_tick(instr, 64'd1);
    mz_event outcome;
    longint first_valid = -1;
    longint ack_end;
    int beats;
    int distance;
    mz_bytes_t empty;
    mz_bytes_t frame;

    // Build the ACK here, so that its beat count is known before it starts
    peer.rcv_nxt = ack;
    peer.last_ack_sent = ack;
    peer.unacked_segments = 0;
    frame = env.peer.make_frame(peer, TcpFlagAck, empty, peer.snd_nxt);
    peer.rcv_nxt = received;
    beats = (frame.size() + 7) / 8;
    env.model_ticks = 1'b0;
    env.peer.put_frame(frame);
    for (int i = 0; i < 2000 && first_valid < 0; i++) begin
      env.wait_cycles(1);
      if (env.mac_rx.vif.tvalid) first_valid = mz_now();
    end
    while (mz_now() < first_valid + beats - 1 + offset - 2) env.wait_cycles(1);
    send_tick(late);
    wait_outcome(trg, late.last_beat_cycle, outcome, 2000);
    ack_end  = rx_end_cycle(index);
    distance = int'(late.last_beat_cycle - ack_end);
    env.wait_cycles(100);
    check(
        outcome != null && (outcome.etype == mz_pkg::EVT_FIRED || outcome.beats[0][39:36] ==
                                  mz_pkg::RSN_DESC),
        $sformatf(
        "session %0d: tick %0d cycles after the ACK fired or was refused with DESC", sid, distance
        ));
    if (outcome == null) begin
      env.model_ticks = 1'b1;
      return;
    end
    sweep[sid][distance] = (outcome.etype == mz_pkg::EVT_FIRED);
    if (outcome.etype != mz_pkg::EVT_FIRED) env.model.sessions[sid].desc_unseen = 1;
    env.model.tick(late);
    env.model.sessions[sid].desc_unseen = 0;
    settle_refused_frame(sid, late.last_beat_cycle);
    settle_short_aborts(sid);
    env.scoreboard.flush();
    env.model_ticks = 1'b1;

    // Take the freed descriptor again, so that every one is in use for the next race
    if (outcome.etype != mz_pkg::EVT_FIRED) hit(instr);
  endtask

  task body();
    mz_session_cfg configs[2];
    configs[0] = new(38);
    configs[1] = new(39);
    configs[1].rec_seq = 0;
    tls_session(configs[1], 9);
    foreach (configs[i]) begin
      if (i == 0) log_plain(configs[i]);
      // A high cwnd floor and a wide window, so that only the descriptors run out
      configs[i].cwnd_floor = 200;
      open_session(configs[i]);
      load_order(178 + i, configs[i].sid, 64);
      arm_ok(964 + 2 * i, 178 + i, 32'h00ea0000 + 32'(i), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      arm_ok(965 + 2 * i, 178 + i, 32'h00ea0100 + 32'(i), 64'd0, 255, mz_pkg::SPEC_NONE, 1'b1,
             mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);

    foreach (configs[i]) begin
      int sid = configs[i].sid;
      int len = 64 + ((i == 0) ? 0 : 22);
      logic [31:0] header_instr = 32'h00ea0000 + 32'(i);
      logic [31:0] none_instr = 32'h00ea0100 + 32'(i);
      longint ack_end;
      longint start;
      int beat;
      int first_fired = -1;
      string outcomes = "";
      int row[int];
      logic [31:0] message_seq;
      logic [15:0] tag;
      progress($sformatf("session %0d: %0d fires one at a time with the ACKs held", sid, FiresToFull
               ));
      env.peer.suspend_acks(sid, 1'b1);
      for (int n = 0; n < FiresToFull; n++) hit(header_instr);
      check(fires_of(964 + 2 * i) == FiresToFull, $sformatf(
            "session %0d: %0d fires, saw %0d", sid, FiresToFull, fires_of(964 + 2 * i)));

      // No descriptor is left for either kind of fire. With the MAC taking every beat, a
      // refused spec=header frame ends on beat 2 of a plain fire and beat 0 of a TLS fire
      // (the guide, The fire path).
      env.mac_tx.pace_enable = 1'b0;
      start = mz_now();
      hit(header_instr);
      beat = aborted_beat(sid, start);
      check(beat == ((i == 0) ? 2 : 0), $sformatf(
            "session %0d: DESC frame aborted on beat %0d, expected %0d", sid, beat, (i == 0) ? 2 : 0
            ));
      env.mac_tx.pace_enable = 1'b1;
      start = mz_now();
      hit(none_instr);
      check(frames_since(sid, start).size() == 0, $sformatf(
            "session %0d: the refused spec=none fire starts no frame", sid));
      check(refusals_of(964 + 2 * i, 8) == 1, $sformatf(
            "session %0d: spec=header fire refused with DESC", sid));
      check(refusals_of(965 + 2 * i, 8) == 1, $sformatf(
            "session %0d: spec=none fire refused with DESC", sid));

      // An ACK of the first segment frees one descriptor, seen once the ACK has settled
      ack_up_to(sid, configs[i].snd_nxt + 32'(len), ack_end);
      wait_rx_idle();
      hit(none_instr);
      check(fires_of(965 + 2 * i) == 1, $sformatf(
            "session %0d: the fire after the ACK left, saw %0d FIRED", sid, fires_of(965 + 2 * i)));

      // The one freed descriptor is taken again
      hit(none_instr);
      check(refusals_of(965 + 2 * i, 8) == 2, $sformatf(
            "session %0d: the next fire refused with DESC again", sid));

      // A tick at each offset after an ACK that frees one descriptor
      progress($sformatf(
               "session %0d: ticks %0d to %0d cycles after an ACK that frees one descriptor",
               sid,
               FirstOffset,
               LastOffset
               ));
      for (int offset = FirstOffset; offset <= LastOffset; offset++)
      ack_race(configs[i], (offset % 2 == 0) ? 965 + 2 * i : 964 + 2 * i,
               (offset % 2 == 0) ? none_instr : header_instr, offset);
      row = sweep[sid];
      foreach (row[distance]) begin
        outcomes = {outcomes, $sformatf(" %0d:%s", distance, row[distance] ? "F" : "D")};
        if (row[distance] && first_fired < 0) first_fired = distance;
      end
      progress($sformatf(
               "session %0d: outcome by cycles from the ACK's last beat to the tick's (F fired, D DESC):%s",
               sid,
               outcomes
               ));
      progress(
          $sformatf(
          "session %0d: first tick that saw the freed descriptor at %0d cycles", sid, first_fired));

      // A host segment waits for a descriptor as a fire does, and leaves once an ACK frees one
      progress($sformatf("session %0d: a host message while every descriptor is in use", sid));
      message_seq = env.model.snd_nxt_of(sid);
      start = mz_now();
      send_message(sid, 16384 + 256 * i, 100, i, tag);
      env.wait_cycles(3000);
      check(frames_at(sid, message_seq, start).size() == 0, $sformatf(
            "session %0d: no host segment leaves while every descriptor is in use", sid));
      ack_up_to(sid, env.model.sessions[sid].segment_ends[0], ack_end);
      expect_ok(tag, $sformatf("HOST_SEND on session %0d after the ACK", sid));
      check(frames_at(sid, message_seq, start).size() == 1, $sformatf(
            "session %0d: the host segment left after the ACK", sid));

      // Every descriptor freed
      env.peer.suspend_acks(sid, 1'b0);
      ack_up_to(sid, env.model.snd_nxt_of(sid), ack_end);
      wait_rx_idle();
      start = mz_now();
      hit(header_instr);
      check(fired_after(964 + 2 * i, start) == 1, $sformatf(
            "session %0d: a fire leaves once every segment is acknowledged", sid));
    end
    drain();
    check_capture();
    check_records(1'b1);
  endtask

  // FIRED events of a trigger from a cycle on
  function int fired_after(int trg, longint after);
    int count = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.cycle >= after && item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg)
        count++;
    end
    return count;
  endfunction
endclass
