// Speculative fires aborted on every beat up to the checksum beat

// Holds one beat of the next frame for a number of cycles; beat 0 is held from before it
// is offered, because the sink's ready is registered
class mz_abort_hold extends mz_tx_hold;
  mz_mac_tx_sink sink;
  int held_beat;
  int cycles;
  int count;

  function new(mz_mac_tx_sink sink, int held_beat, int cycles);
    this.sink = sink;
    this.held_beat = held_beat;
    this.cycles = cycles;
    count = 0;
  endfunction

  function bit hold(int beat);
    if (beat != held_beat || count >= cycles) return 1'b0;
    if (sink.current == null) return held_beat == 0;
    count++;
    return 1'b1;
  endfunction
endclass

class mz_test_abort_beat extends mz_race_test;
  localparam int Body = 120;
  localparam int LongBody = 200;
  localparam int ShortBody = 80;
  localparam int ChecksumBeat = 6;
  // The kill is written while the beat before the target is held. The guide bounds no
  // latency from a register write to the late kill check, so the hold is long enough for
  // the write (about 6 cycles on the register port) and any settling inside the engine.
  localparam int HoldCycles = 64;
  // cwnd starts at ten segments (the guide, Timers and congestion control). With 110-byte
  // segments a 120-byte body leaves 20 bytes of cwnd after 9 plain fires and a 142-byte TLS
  // record 106 after 7, so the next fire fails and an 8-byte body (30 on TLS) still fits.
  localparam int CwndMss = 110;
  localparam int TinyBody = 8;
  // A fire passes the descriptor check with at most 29 of 32 descriptors in use, because
  // three are kept for frames issued and not yet committed (the guide, Retransmission)
  localparam int DescFill = mz_pkg::CfgDescPerSession - 2;

  string part;
  mz_session_cfg configs[$];
  int aborts_by_beat[7];

  function new(mz_tb_env env);
    super.new(env, "abort_beat");
    watchdog_cycles = 600000;
    if (!$value$plusargs("PART=%s", part)) part = "kill";
  endfunction

  // One session without and one with 802.1Q and timestamps
  task open_sessions(int first_sid);
    for (int i = 0; i < 2; i++) begin
      mz_session_cfg cfg = new(first_sid + i);
      cfg.peer_wscale = 0;
      cfg.peer_wnd = 16'd4000;
      cfg.vlan_on = (i == 1);
      cfg.ts_on = (i == 1);
      // cwnd of ten segments of 110 bytes decides first, or the descriptors with a window
      // and cwnd floor wider than every fire of the run
      if (part == "cwnd") begin
        cfg.mss = CwndMss;
        cfg.cwnd_floor = 1;
      end else if (part == "desc") begin
        cfg.peer_wnd   = 16'hffff;
        cfg.cwnd_floor = 200;
      end
      session_mode(cfg, first_sid + i);
      open_session(cfg);
      configs.push_back(cfg);
    end
  endtask

  function logic [31:0] instr_of(int sid, int index);
    return 32'h00ab_0000 + 32'(sid * 4 + index);
  endfunction

  // Events of a trigger after an index of the event log
  function int events_of(int trg, mz_pkg::evt_type_e etype, int from);
    int count = 0;
    for (int i = from; i < env.host.event_log.size(); i++) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == etype && int'(item.beats[0][35:24]) == trg) count++;
    end
    return count;
  endfunction

  function int last_beat_of(mz_frame frame);
    return (frame.size() - 1) / 8;
  endfunction

  // Statistics that an abort moves, and those it must not
  task read_counts(output int counts[4]);
    read_stat(12'h100, counts[0]);
    read_stat(12'h104, counts[1]);
    read_stat(12'h108, counts[2]);
    read_stat(12'h10c, counts[3]);
  endtask

  // Kill the session while the beat ahead of the target is held
  task kill_round(mz_session_cfg cfg, int trg, int beat, bit by_mask);
    int sid = cfg.sid;
    string what = $sformatf("session %0d%s, beat %0d", sid, cfg.vlan_on ? " (802.1Q)" : "", beat);
    logic [11:0] kill_addr = by_mask ? ((sid < 32) ? 12'h010 : 12'h014) : 12'h008;
    logic [31:0] kill_value = by_mask ? (32'h1 << (sid % 32)) : 32'h3;
    logic [31:0] clear_value = by_mask ? 32'h0 : 32'h1;
    logic [31:0] seq_before = env.model.snd_nxt_of(sid);
    longint unsigned rec_before = env.model.sessions[sid].rec_seq;
    logic [15:0] id_before = env.model.sessions[sid].ip_id;
    longint unsigned counters_before[mz_pkg::AppCtrs] = env.model.sessions[sid].counters;
    int writes_before = env.ddr.writes_accepted;
    int log_before = env.host.event_log.size();
    int counts_before[4];
    int counts_after[4];
    mz_abort_hold hold = new(env.mac_tx, beat - 1, HoldCycles);
    mz_tick hit = make_tick(instr_of(sid, 0), 64'd1);
    mz_tick next = make_tick(instr_of(sid, 0), 64'd2);
    mz_event outcome;
    mz_frame_q frames;
    longint start;
    longint written_at = -1;
    bit written = 1'b0;

    read_counts(counts_before);
    env.model_ticks = 1'b0;
    env.mac_tx.hold_policy = hold;
    start = mz_now();
    fork
      send_tick(hit);
      begin
        for (int cycle = 0; cycle < 2000 && !written; cycle++) begin
          mz_frame current = env.mac_tx.current;
          if (current != null && current.size() / 8 == beat - 1 && hold.count > 0 &&
              env.mac_tx.vif.tvalid) begin
            env.host.write_reg(kill_addr, kill_value);
            written_at = mz_now();
            written = 1'b1;
          end else env.wait_cycles(1);
        end
      end
    join
    check(written, {what, ": the frame reached the held beat and the kill was written"});
    wait_outcome(trg, start, outcome);
    env.wait_cycles(100);
    env.host.write_reg(kill_addr, clear_value);
    env.mac_tx.hold_policy = null;

    // The model replays the tick as a fire killed on the target beat
    env.model.late_kill_beat[sid] = beat;
    env.model.tick(hit);
    env.model.late_kill_beat[sid] = -1;
    settle_short_aborts(sid);
    env.scoreboard.flush();
    env.model_ticks = 1'b1;

    frames = frames_since(sid, hit.last_beat_cycle);
    check(
        outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
              outcome.beats[0][39:36] == mz_pkg::RSN_KILL,
        {what, ": REFUSED with KILL"});
    check(frames.size() == 1 && frames[0].aborted, $sformatf(
          "%s: one frame, aborted (%0d frames)", what, frames.size()));
    if (frames.size() > 0) begin
      progress($sformatf(
               "%s: tick at cycle %0d, first beat at %0d, kill written by %0d, last beat at %0d",
               what,
               hit.last_beat_cycle,
               frames[0].first_beat_cycle,
               written_at,
               frames[0].last_beat_cycle
               ));
      check(last_beat_of(frames[0]) == beat, $sformatf(
            "%s: the abort flag is on beat %0d (%0d bytes)",
            what,
            last_beat_of(
                frames[0]
            ),
            frames[0].size()
            ));
      if (frames[0].aborted && last_beat_of(frames[0]) <= ChecksumBeat)
        aborts_by_beat[last_beat_of(frames[0])]++;
    end

    // Nothing advanced: one REFUSED, no FIRED, no ring write, statistics
    env.wait_cycles(300);
    check(events_of(trg, mz_pkg::EVT_REFUSED, log_before) == 1 && events_of(
          trg, mz_pkg::EVT_FIRED, log_before) == 0, {what, ": exactly one REFUSED and no FIRED"});
    check(env.ddr.writes_accepted == writes_before, $sformatf(
          "%s: no ring write for the aborted frame (%0d writes)",
          what,
          env.ddr.writes_accepted - writes_before
          ));
    read_counts(counts_after);
    check(
        counts_after[0] == counts_before[0] && counts_after[1] == counts_before[1] + 1 &&
              counts_after[2] == counts_before[2] && counts_after[3] == counts_before[3] + 1,
        $sformatf(
        "%s: TX_FRAMES +%0d, TX_ABORTS +%0d, FIRES +%0d, REFUSALS +%0d, expected 0, 1, 0, 1",
        what,
        counts_after[0] - counts_before[0],
        counts_after[1] - counts_before[1],
        counts_after[2] - counts_before[2],
        counts_after[3] - counts_before[3]
        ));

    // The next fire leaves with the numbers the aborted frame would have used
    log_before = env.host.event_log.size();
    start = mz_now();
    send_tick(next);
    wait_outcome(trg, start, outcome);
    env.wait_cycles(100);
    check(outcome != null && outcome.etype == mz_pkg::EVT_FIRED, {what, ": the next hit fired"});
    if (outcome != null && outcome.etype == mz_pkg::EVT_FIRED) begin
      check(
          outcome.beats[1][111:80] == seq_before, $sformatf(
          "%s: next fire at seq 0x%08x, expected 0x%08x", what, outcome.beats[1][111:80], seq_before
          ));
      check(outcome.beats[0][127:64] == (tls_mode ? rec_before : 64'd0), $sformatf(
            "%s: next fire on record %0d, expected %0d",
            what,
            outcome.beats[0][127:64],
            tls_mode ? rec_before : 0
            ));
    end
    frames = frames_since(sid, next.last_beat_cycle);
    check(frames.size() >= 1 && !frames[0].aborted, {what, ": the next fire left whole"});
    if (frames.size() >= 1) begin
      mz_segment segment = mz_parse_frame(frames[0].data);
      check(segment.ip_id == id_before, $sformatf(
            "%s: next fire with IP ID 0x%04x, expected 0x%04x", what, segment.ip_id, id_before));
      if (!tls_mode) begin
        mz_bytes_t digits = env.model.ascii_decimal(counters_before[0], 10);
        bit same = segment.payload.size() >= 42;
        for (int i = 0; same && i < 10; i++) same = (segment.payload[32+i] == digits[i]);
        check(same, $sformatf("%s: next fire carries counter 0 at %0d", what, counters_before[0]));
      end
    end
    wait_acked(sid);
    env.scoreboard.flush();
    progress($sformatf(
             "%s: killed by %s, aborted on beat %0d, next fire at 0x%08x",
             what,
             by_mask ? "the session's kill bit" : "kill_all",
             beat,
             seq_before
             ));
  endtask

  // Two hits of one tick: the older does not fit the peer window, so its frame runs to its
  // checksum beat for the younger, which leaves on the same numbers
  task follower_round(mz_session_cfg cfg, int trg_long, int trg_short);
    int sid = cfg.sid;
    string what = $sformatf("session %0d%s", sid, cfg.vlan_on ? " (802.1Q)" : "");
    logic [31:0] seq_before = env.model.snd_nxt_of(sid);
    longint unsigned rec_before = env.model.sessions[sid].rec_seq;
    int window = wire_len(ShortBody) + (wire_len(LongBody) - wire_len(ShortBody)) / 2;
    mz_tick hit = make_tick(instr_of(sid, 1), 64'd1);
    mz_frame_q frames;
    mz_event outcome;
    int log_before = env.host.event_log.size();
    env.peer.set_window(sid, window);
    env.wait_cycles(200);
    send_tick(hit);
    wait_outcome(trg_short, hit.last_beat_cycle, outcome);
    env.wait_cycles(200);
    check(events_of(trg_long, mz_pkg::EVT_REFUSED, log_before) == 1 && refusals_of(
          trg_long, mz_pkg::RSN_PEER_WINDOW) >= 1, {
          what, ": the older hit is refused with PEER_WINDOW"});
    check(
        outcome != null && outcome.etype == mz_pkg::EVT_FIRED &&
              outcome.beats[1][111:80] == seq_before &&
              outcome.beats[0][127:64] == (tls_mode ? rec_before : 64'd0),
        {what, ": the younger hit fired on the older one's sequence and record numbers"});
    frames = frames_since(sid, hit.last_beat_cycle);
    check(frames.size() == 2 && frames[0].aborted && !frames[1].aborted, $sformatf(
          "%s: an aborted frame, then a whole one (%0d frames)", what, frames.size()));
    if (frames.size() > 0 && frames[0].aborted) begin
      progress($sformatf(
               "%s: tick at cycle %0d, refused frame from %0d to %0d",
               what,
               hit.last_beat_cycle,
               frames[0].first_beat_cycle,
               frames[0].last_beat_cycle
               ));
      check(last_beat_of(frames[0]) == ChecksumBeat, $sformatf(
            "%s: the refused frame with a fire behind it ends on its checksum beat, ends on beat %0d",
            what,
            last_beat_of(
                frames[0]
            )
            ));
      if (last_beat_of(frames[0]) <= ChecksumBeat) aborts_by_beat[last_beat_of(frames[0])]++;
    end
    env.peer.set_window(sid, 4000);
    wait_acked(sid);
    env.scoreboard.flush();
    progress($sformatf(
             "%s: window %0d bytes, older hit aborted on beat %0d, younger fired",
             what,
             window,
             (frames.size() > 0) ? last_beat_of(
                 frames[0]
             ) : -1
             ));
  endtask

  // The peer window is too small before the tick and beat 0 is held from before it is
  // offered, so the window check settles while the frame waits on its first beat and the
  // frame must end on beat 1 at the latest
  task window_round(mz_session_cfg cfg, int trg);
    int sid = cfg.sid;
    string what = $sformatf("session %0d%s", sid, cfg.vlan_on ? " (802.1Q)" : "");
    logic [31:0] seq_before = env.model.snd_nxt_of(sid);
    longint unsigned rec_before = env.model.sessions[sid].rec_seq;
    mz_abort_hold hold = new(env.mac_tx, 0, HoldCycles);
    mz_tick hit = make_tick(instr_of(sid, 0), 64'd1);
    mz_tick next = make_tick(instr_of(sid, 0), 64'd2);
    mz_event outcome;
    mz_frame_q frames;
    env.peer.set_window(sid, wire_len(Body) - 10);
    wait_rx_idle();
    env.wait_cycles(100);
    env.mac_tx.hold_policy = hold;
    send_tick(hit);
    wait_outcome(trg, hit.last_beat_cycle, outcome);
    env.wait_cycles(100);
    env.mac_tx.hold_policy = null;
    settle_refused_frame(sid, hit.last_beat_cycle);
    settle_short_aborts(sid);
    env.scoreboard.flush();
    check(
        outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
              outcome.beats[0][39:36] == mz_pkg::RSN_PEER_WINDOW,
        {what, ": REFUSED with PEER_WINDOW"});
    frames = frames_since(sid, hit.last_beat_cycle);
    if (frames.size() > 0) begin
      progress($sformatf(
               "%s: tick at cycle %0d, refused frame from %0d to %0d",
               what,
               hit.last_beat_cycle,
               frames[0].first_beat_cycle,
               frames[0].last_beat_cycle
               ));
      check(frames[0].aborted && last_beat_of(frames[0]) <= 1, $sformatf(
            "%s: the frame held on beat 0 ends on beat 1 at the latest, ends on beat %0d",
            what,
            last_beat_of(
                frames[0]
            )
            ));
      if (frames[0].aborted && last_beat_of(frames[0]) <= ChecksumBeat)
        aborts_by_beat[last_beat_of(frames[0])]++;
    end else progress({what, ": refused before its frame started"});

    // The next fire takes the numbers the refused one would have used
    env.peer.set_window(sid, 4000);
    wait_rx_idle();
    env.wait_cycles(100);
    send_tick(next);
    wait_outcome(trg, next.last_beat_cycle, outcome);
    check(
        outcome != null && outcome.etype == mz_pkg::EVT_FIRED &&
              outcome.beats[1][111:80] == seq_before &&
              outcome.beats[0][127:64] == (tls_mode ? rec_before : 64'd0),
        {what, ": the next fire leaves on the refused fire's sequence and record numbers"});
    wait_acked(sid);
    env.scoreboard.flush();
  endtask

  // Refusal by the head check of the part, with the beat the guide gives for it: beat 0
  // held until after the decision ends a plain frame on beat 1 and a TLS frame, whose beat 0
  // is offered after the decision, on beat 0; a MAC taking every beat at once sees beat 2 of
  // a plain fire and beat 0 of a TLS fire (the guide, The fire path)
  task head_round(mz_session_cfg cfg, int trg, int reason, bit hold_first);
    int sid = cfg.sid;
    string what = $sformatf(
        "session %0d%s, %s",
        sid,
        cfg.vlan_on ? " (802.1Q)" : "",
        hold_first ? "beat 0 held" : "every beat taken"
    );
    int expected_beat = tls_mode ? 0 : (hold_first ? 1 : 2);
    logic [31:0] seq_before = env.model.snd_nxt_of(sid);
    longint unsigned rec_before = env.model.sessions[sid].rec_seq;
    int writes_before = env.ddr.writes_accepted;
    int log_before = env.host.event_log.size();
    int counts_before[4];
    int counts_after[4];
    mz_abort_hold hold = new(env.mac_tx, 0, HoldCycles);
    mz_tick hit = make_tick(instr_of(sid, 0), 64'd3);
    mz_event outcome;
    mz_frame_q frames;
    read_counts(counts_before);
    if (hold_first) env.mac_tx.hold_policy = hold;
    else env.mac_tx.pace_enable = 1'b0;
    send_tick(hit);
    wait_outcome(trg, hit.last_beat_cycle, outcome);
    env.wait_cycles(100);
    env.mac_tx.hold_policy = null;
    env.mac_tx.pace_enable = 1'b1;
    settle_refused_frame(sid, hit.last_beat_cycle);
    settle_short_aborts(sid);
    env.scoreboard.flush();
    check(
        outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
              int'(outcome.beats[0][39:36]) == reason,
        $sformatf("%s: REFUSED with reason %0d", what, reason));
    frames = frames_since(sid, hit.last_beat_cycle);
    check(frames.size() == 1 && frames[0].aborted, $sformatf(
          "%s: one frame, aborted (%0d frames)", what, frames.size()));
    if (frames.size() > 0) begin
      progress($sformatf(
               "%s: tick at cycle %0d, refused frame from %0d to %0d, last beat %0d",
               what,
               hit.last_beat_cycle,
               frames[0].first_valid_cycle,
               frames[0].last_beat_cycle,
               last_beat_of(
                   frames[0]
               )
               ));
      check(frames[0].aborted && last_beat_of(frames[0]) == expected_beat, $sformatf(
            "%s: the refused frame ends on beat %0d, ends on beat %0d",
            what,
            expected_beat,
            last_beat_of(
                frames[0]
            )
            ));
      if (frames[0].aborted && last_beat_of(frames[0]) <= ChecksumBeat)
        aborts_by_beat[last_beat_of(frames[0])]++;
    end

    // Nothing advanced: one REFUSED, no FIRED, no ring write, statistics
    check(events_of(trg, mz_pkg::EVT_REFUSED, log_before) == 1 && events_of(
          trg, mz_pkg::EVT_FIRED, log_before) == 0, {what, ": exactly one REFUSED and no FIRED"});
    check(env.ddr.writes_accepted == writes_before, $sformatf(
          "%s: no ring write for the aborted frame (%0d writes)",
          what,
          env.ddr.writes_accepted - writes_before
          ));
    read_counts(counts_after);
    check(
        counts_after[0] == counts_before[0] && counts_after[1] == counts_before[1] + 1 &&
              counts_after[2] == counts_before[2] && counts_after[3] == counts_before[3] + 1,
        $sformatf(
        "%s: TX_FRAMES +%0d, TX_ABORTS +%0d, FIRES +%0d, REFUSALS +%0d, expected 0, 1, 0, 1",
        what,
        counts_after[0] - counts_before[0],
        counts_after[1] - counts_before[1],
        counts_after[2] - counts_before[2],
        counts_after[3] - counts_before[3]
        ));
    check(env.model.snd_nxt_of(sid) == seq_before && env.model.sessions[sid].rec_seq == rec_before,
          {what, ": the model's numbers did not move"});
  endtask

  // Fill cwnd or the descriptors with the ACKs held, refuse a fire with beat 0 held and
  // with every beat taken, then a fire with a younger one behind it, whose frame runs to its
  // checksum beat. The next fire that leaves takes the refused fires' numbers.
  task reason_rounds(mz_session_cfg cfg);
    int sid = cfg.sid;
    string what = $sformatf("session %0d%s", sid, cfg.vlan_on ? " (802.1Q)" : "");
    bit by_cwnd = (part == "cwnd");
    int reason = by_cwnd ? mz_pkg::RSN_CWND : mz_pkg::RSN_DESC;
    int fills = by_cwnd ? 10 * CwndMss / wire_len(Body) : DescFill;
    int trg = 10 * sid;
    int trg_long = 10 * sid + 4;
    int trg_short = 10 * sid + 3;
    logic [31:0] seq_before;
    longint unsigned rec_before;
    logic [15:0] id_before;
    mz_tick hit;
    mz_tick next;
    mz_event outcome;
    mz_frame_q frames;
    int log_before;

    progress($sformatf("%s: %0d fires one at a time with the ACKs held", what, fills));
    env.peer.suspend_acks(sid, 1'b1);
    for (int n = 0; n < fills; n++) begin
      hit = make_tick(instr_of(sid, 0), 64'd1);
      send_tick(hit);
      wait_outcome(trg, hit.last_beat_cycle, outcome);
      check(outcome != null && outcome.etype == mz_pkg::EVT_FIRED, $sformatf(
            "%s: fire %0d of %0d left", what, n + 1, fills));
      env.wait_cycles(60);
    end
    seq_before = env.model.snd_nxt_of(sid);
    rec_before = env.model.sessions[sid].rec_seq;
    id_before  = env.model.sessions[sid].ip_id;

    head_round(cfg, trg, reason, 1'b1);
    head_round(cfg, trg, reason, 1'b0);

    // The older hit fails its check, so its frame runs to the checksum beat for the younger
    log_before = env.host.event_log.size();
    hit = make_tick(instr_of(sid, 2), 64'd1);
    send_tick(hit);
    wait_outcome(trg_short, hit.last_beat_cycle, outcome);
    env.wait_cycles(200);
    settle_refused_frame(sid, hit.last_beat_cycle);
    settle_short_aborts(sid);
    env.scoreboard.flush();
    check(events_of(trg_long, mz_pkg::EVT_REFUSED, log_before) == 1 && refusals_of(trg_long, reason
          ) >= 1, $sformatf("%s: the older hit is refused with reason %0d", what, reason));
    if (by_cwnd)
      check(
          outcome != null && outcome.etype == mz_pkg::EVT_FIRED &&
              outcome.beats[1][111:80] == seq_before &&
              outcome.beats[0][127:64] == (tls_mode ? rec_before : 64'd0),
          {what, ": the younger hit fired on the older one's sequence and record numbers"});
    else
      check(
          outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
                int'(outcome.beats[0][39:36]) == reason,
          $sformatf("%s: the younger hit is refused with reason %0d too", what, reason));
    frames = frames_since(sid, hit.last_beat_cycle);
    check(frames.size() == 2 && frames[0].aborted && frames[1].aborted == !by_cwnd, $sformatf(
          "%s: an aborted frame, then a %s one (%0d frames)",
          what,
          by_cwnd ? "whole" : "refused",
          frames.size()
          ));
    if (frames.size() > 0 && frames[0].aborted) begin
      progress($sformatf(
               "%s: older hit's frame from %0d to %0d, last beat %0d",
               what,
               frames[0].first_valid_cycle,
               frames[0].last_beat_cycle,
               last_beat_of(
                   frames[0]
               )
               ));
      check(last_beat_of(frames[0]) == ChecksumBeat, $sformatf(
            "%s: the refused frame with a fire behind it ends on its checksum beat, ends on beat %0d",
            what,
            last_beat_of(
                frames[0]
            )
            ));
      if (last_beat_of(frames[0]) <= ChecksumBeat) aborts_by_beat[last_beat_of(frames[0])]++;
    end

    // Free every descriptor and cwnd; the next fire takes the numbers left by the refusals
    if (!by_cwnd) begin
      env.peer.suspend_acks(sid, 1'b0);
      env.peer.send_ack(env.peer.by_sid(sid));
      wait_rx_idle();
      next = make_tick(instr_of(sid, 0), 64'd2);
      send_tick(next);
      wait_outcome(trg, next.last_beat_cycle, outcome);
      env.wait_cycles(100);
      check(
          outcome != null && outcome.etype == mz_pkg::EVT_FIRED &&
              outcome.beats[1][111:80] == seq_before &&
              outcome.beats[0][127:64] == (tls_mode ? rec_before : 64'd0),
          {what, ": the next fire leaves on the refused fires' sequence and record numbers"});
      frames = frames_since(sid, next.last_beat_cycle);
      check(frames.size() >= 1 && !frames[0].aborted, {what, ": the next fire left whole"});
      if (frames.size() >= 1)
        check(mz_parse_frame(frames[0].data).ip_id == id_before, $sformatf(
              "%s: next fire with IP ID 0x%04x, expected 0x%04x",
              what,
              mz_parse_frame(
                  frames[0].data
              ).ip_id,
              id_before
              ));
    end else begin
      frames = frames_since(sid, hit.last_beat_cycle);
      if (frames.size() == 2)
        check(mz_parse_frame(frames[1].data).ip_id == id_before, $sformatf(
              "%s: the younger fire with IP ID 0x%04x, expected 0x%04x",
              what,
              mz_parse_frame(
                  frames[1].data
              ).ip_id,
              id_before
              ));
      env.peer.suspend_acks(sid, 1'b0);
      env.peer.send_ack(env.peer.by_sid(sid));
      wait_rx_idle();
    end
    wait_acked(sid);
    env.scoreboard.flush();
  endtask

  task body();
    open_sessions(tls_mode ? 4 : 44);
    foreach (configs[i]) begin
      int sid = configs[i].sid;
      load_order(2 * sid, sid, Body);
      arm_ok(10 * sid, 2 * sid, instr_of(sid, 0), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    end

    if (part == "window") begin
      foreach (configs[i]) window_round(configs[i], 10 * configs[i].sid);
    end else if (part == "cwnd" || part == "desc") begin
      foreach (configs[i]) begin
        int sid = configs[i].sid;
        mz_patch_cfg none[$];
        mz_bytes_t tiny;
        logic [15:0] tag;
        for (int b = 0; b < TinyBody; b++) tiny.push_back(8'h61 + 8'(b));
        template_load(2 * sid + 1, sid, tiny, none, 256 * ((2 * sid + 1) % 64), tag);
        expect_ok(tag, "TMPL_LOAD of the short template");
        arm_ok(10 * sid + 4, 2 * sid, instr_of(sid, 2), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
               mz_pkg::COND_ANY);
        arm_ok(10 * sid + 3, 2 * sid + 1, instr_of(sid, 2), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
               mz_pkg::COND_ANY);
        reason_rounds(configs[i]);
      end
    end else if (part == "follower") begin
      foreach (configs[i]) begin
        int sid = configs[i].sid;
        load_order(2 * sid + 1, sid, ShortBody);
        load_order(2 * sid + 100, sid, LongBody);
        arm_ok(10 * sid + 1, 2 * sid + 100, instr_of(sid, 1), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
               mz_pkg::COND_ANY);
        arm_ok(10 * sid + 2, 2 * sid + 1, instr_of(sid, 1), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
               mz_pkg::COND_ANY);
        follower_round(configs[i], 10 * sid + 1, 10 * sid + 2);
      end
    end else begin
      for (int beat = 1; beat <= ChecksumBeat; beat++)
      foreach (configs[i]) kill_round(configs[i], 10 * configs[i].sid, beat, (beat + i) % 2 == 1);
    end

    foreach (aborts_by_beat[i])
      progress($sformatf("aborts on beat %0d: %0d", i, aborts_by_beat[i]));
    drain();
    check_capture();
    if (tls_mode) check_records(1'b1);
  endtask
endclass
