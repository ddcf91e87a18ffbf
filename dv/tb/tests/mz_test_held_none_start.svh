// Start of a held spec = none fire against its descriptor

class mz_test_held_none_start extends mz_wire_test;
  localparam bit Formal = mz_pkg::CfgSessions == 4;
  localparam int Modes = 3;
  localparam int Mss = 128;
  localparam int TemplateLen = 30;
  // Session, template and trigger IDs that every build has
  localparam int FirstId = 1;
  // Lengths whose last segment, plain or TLS, is long enough for a tick in it
  localparam int Lengths[3] = '{600, 870, 1000};
  // Segment of the message and cycles from its first offer to the tick: three points of the
  // second segment, one of the third and one of the last (segment 0)
  localparam int Segments[5] = '{2, 2, 2, 3, 0};
  localparam int Offsets[5] = '{0, 8, 16, 8, 0};
  // Interface guide, Host sends and raw frames: a held spec = none fire whose session has a
  // free descriptor for it by the cycle before the last segment's last beat, with that
  // segment counted as committed, starts within 3 cycles of that beat. Otherwise it starts
  // within 6 cycles of it or is refused with DESC.
  localparam int StartLimit = 3;
  localparam int LateLimit = 6;
  // Interface guide, Host sends and raw frames: an ACK's first free counts for a held
  // spec = none fire from the 12th cycle after the ACK frame's last beat, and each further
  // free of the session 5 cycles after the one before (Where requests meet)
  localparam int AckSeen = 12;
  localparam int DescStep = mz_ref_model::DescSeenStep;
  // Interface guide, Retransmission: three descriptors a session are kept back
  localparam int DescLimit = int'(mz_pkg::CfgDescPerSession) - 3;
  // A tick in the last segment ends at least the tick-to-wire limit of 12 cycles before that
  // segment's last beat, so that the bound covers it
  localparam int TickToWire = 12;

  string mode_names[Modes] = '{"plain", "AES-128", "AES-256"};
  int worst[Modes];
  int late[Modes];
  int cases[Modes];
  int late_worst[Modes];
  int late_cases[Modes];
  int refused[Modes];

  function new(mz_tb_env env);
    super.new(env, "held_none_start");
    watchdog_cycles = 800000;
  endfunction

  function int id_of(int mode);
    return FirstId + mode;
  endfunction

  function logic [31:0] instr_of(int mode);
    return 32'h00d7_0200 + 32'(mode);
  endfunction

  function int record_overhead(int mode);
    return (mode == 0) ? 0 : 22;
  endfunction

  // Whole data frame of a session that ends at a sequence number, or null
  function mz_frame frame_ending(int sid, logic [31:0] end_seq, longint after);
    mz_frame_q frames = session_frames(sid, 1'b1, after);
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      if (segment.seq + 32'(segment.payload.size()) == end_seq) return frames[i];
    end
    return null;
  endfunction

  // First whole data frame of a session after a cycle, or null
  function mz_frame first_frame(int sid, longint after);
    mz_frame_q frames = session_frames(sid, 1'b1, after);
    return (frames.size() > 0) ? frames[0] : null;
  endfunction

  // FIRED event of a trigger after a cycle, or null
  function mz_event fired_after(int trg, longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg &&
          item.cycle > after)
        return item;
    end
    return null;
  endfunction

  // ACK frame that the peer sent to a session
  function bit peer_ack(mz_segment segment, int sid);
    mz_model_session session = env.model.sessions[sid];
    return segment.valid && segment.dst_port == session.src_port &&
        segment.dst_ip == session.src_ip && segment.src_port == session.dst_port &&
        (segment.flags & TcpFlagAck) != 0;
  endfunction

  // Ends of a session's data segments that started by a cycle, in wire order
  function void segment_ends(int sid, longint by, ref logic [31:0] ends[$]);
    bit known[logic [31:0]];
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      mz_segment segment;
      logic [31:0] segment_end;
      if (frame.aborted || frame.first_valid_cycle > by) continue;
      segment = mz_parse_frame(frame.data);
      if (!of_session(segment, sid) || segment.payload.size() == 0) continue;
      segment_end = segment.seq + 32'(segment.payload.size());
      if (known.exists(segment_end)) continue;
      known[segment_end] = 1'b1;
      ends.push_back(segment_end);
    end
  endfunction

  // Cycle from which the check sees each descriptor that the peer's ACKs freed, by segment
  // end, counted from the ACK frames at the port. A descriptor that a lower-numbered session
  // frees between the ACK and the free delays it by one cycle.
  function void seen_cycles(int sid, longint by, ref longint seen[logic [31:0]],
                            ref longint lower_frees[$]);
    logic [31:0] ends[$];
    longint previous = -1;
    segment_ends(sid, by, ends);
    foreach (env.mac_rx.history[i]) begin
      mz_frame frame = env.mac_rx.history[i];
      mz_segment segment = mz_parse_frame(frame.data);
      int index = 0;
      if (frame.error || frame.dropped || !peer_ack(segment, sid)) continue;
      foreach (ends[j]) begin
        longint cycle;
        int delay = 0;
        if (seen.exists(ends[j]) || $signed(ends[j] - segment.ack) > 0) continue;
        cycle = frame.last_beat_cycle + AckSeen + DescStep * index;
        if (previous >= 0 && previous + DescStep > cycle) cycle = previous + DescStep;
        foreach (lower_frees[k])
        if (lower_frees[k] >= frame.last_beat_cycle && lower_frees[k] < cycle) delay++;
        cycle += delay;
        seen[ends[j]] = cycle;
        previous = cycle;
        index++;
      end
    end
  endfunction

  // Whether the session had a free descriptor for its fire by the cycle before the last
  // segment's last beat, with every segment that started by that beat in use until seen freed
  function bit desc_in_time(int sid, longint last_beat, string label);
    longint seen[logic [31:0]];
    longint lower_frees[$];
    logic [31:0] ends[$];
    int in_use = 0;
    longint last_ack = -1;
    for (int lower = 0; lower < sid; lower++) begin
      longint lower_seen[logic [31:0]];
      longint none[$];
      seen_cycles(lower, last_beat, lower_seen, none);
      foreach (lower_seen[segment_end]) lower_frees.push_back(lower_seen[segment_end]);
    end
    seen_cycles(sid, last_beat, seen, lower_frees);
    segment_ends(sid, last_beat, ends);
    foreach (ends[i]) if (!seen.exists(ends[i]) || seen[ends[i]] > last_beat - 1) in_use++;
    foreach (env.mac_rx.history[i]) begin
      mz_frame frame = env.mac_rx.history[i];
      if (frame.last_beat_cycle <= last_beat && peer_ack(mz_parse_frame(frame.data), sid))
        last_ack = frame.last_beat_cycle;
    end
    progress($sformatf(
             "%s: %0d descriptors in use the cycle before the last beat at %0d, limit %0d, last ACK ended at %0d, %0d cycles before",
             label,
             in_use,
             last_beat,
             DescLimit,
             last_ack,
             last_beat - last_ack
             ));
    return in_use <= DescLimit;
  endfunction

  function int fire_events_after(int trg, longint after);
    mz_event found[$];
    int count = 0;
    fire_events(trg, found);
    foreach (found[i]) if (found[i].cycle > after) count++;
    return count;
  endfunction

  // One message and one tick into one of its segments
  task round(int mode, int index, int len, int segment_choice, int offset);
    int sid = id_of(mode);
    int trg = id_of(mode);
    int wire_len = len + record_overhead(mode);
    int segments = (wire_len + Mss - 1) / Mss;
    int target = (segment_choice == 0) ? segments : segment_choice;
    bit in_last = target == segments;
    string label = $sformatf("%s round %0d", mode_names[mode], index);
    logic [31:0] start = env.model.snd_nxt_of(sid);
    logic [31:0] message_end = start + 32'(wire_len);
    longint unsigned message_rec = env.model.sessions[sid].rec_seq;
    longint begin_cycle = mz_now();
    mz_tick hit = make_tick(instr_of(mode), 64'd1);
    mz_frame target_frame = null;
    mz_frame last_segment;
    mz_frame fire_frame;
    mz_event fired;
    mz_event outcome[$];
    logic [15:0] tag;
    bit in_target;
    bit in_time;
    int limit;
    int gap;

    progress($sformatf(
             "%s: HOST_SEND of %0d bytes (%0d segments) on session %0d, tick %0d cycles into segment %0d",
             label,
             len,
             segments,
             sid,
             offset,
             target
             ));
    send_message(sid, 0, len, index + 16 * mode, tag);

    // Wait for the target segment on the wire, then tick
    for (int i = 0; i < 5000 && target_frame == null; i++) begin
      mz_frame offered;
      env.wait_cycles(1);
      offered = env.mac_tx.current;
      if (offered == null || offered.first_valid_cycle <= begin_cycle) continue;
      if (session_frames(sid, 1'b1, begin_cycle).size() == target - 1) target_frame = offered;
    end
    check(target_frame != null, $sformatf("%s: segment %0d started", label, target));
    if (target_frame == null) return;
    env.wait_cycles(offset);
    send_tick(hit);
    expect_ok(tag, $sformatf("%s: HOST_SEND", label));
    for (int i = 0; i < 5000 && fire_events_after(trg, begin_cycle) == 0; i++) env.wait_cycles(1);
    drain();

    // Check that the tick ended while the target segment was offered, early enough in the
    // last segment
    in_target = mz_parse_frame(target_frame.data).seq == start + 32'((target - 1) * Mss);
    in_target &= hit.last_beat_cycle >= target_frame.first_valid_cycle;
    in_target &= hit.last_beat_cycle <= target_frame.last_beat_cycle;
    if (in_last) in_target &= hit.last_beat_cycle + TickToWire <= target_frame.last_beat_cycle;
    check(in_target, $sformatf(
          "%s: tick at cycle %0d within segment %0d, cycles %0d to %0d",
          label,
          hit.last_beat_cycle,
          target,
          target_frame.first_valid_cycle,
          target_frame.last_beat_cycle
          ));

    // Check order and numbers: the fire follows the message, with the next sequence number
    // and, on TLS, the record after the message's
    last_segment = frame_ending(sid, message_end, begin_cycle);
    check(last_segment != null, $sformatf("%s: the message ended on the wire", label));
    fire_events(trg, outcome);
    while (outcome.size() > 0 && outcome[0].cycle <= begin_cycle) void'(outcome.pop_front());
    check(outcome.size() == 1, $sformatf(
          "%s: one outcome of trigger %0d, saw %0d", label, trg, outcome.size()));
    if (last_segment == null) return;

    // Class the round by the descriptor count the cycle before the last beat. A late one may
    // start within 6 cycles or be refused with DESC, which the scoreboard checks against the
    // model.
    in_time = desc_in_time(sid, last_segment.last_beat_cycle, label);
    limit   = in_time ? StartLimit : LateLimit;
    progress($sformatf(
             "%s: class %s, start limit %0d cycles", label, in_time ? "in time" : "late", limit));
    if (outcome.size() > 0 && outcome[0].etype == mz_pkg::EVT_REFUSED) begin
      int reason = int'(outcome[0].beats[0][39:36]);
      check(!in_time && reason == mz_pkg::RSN_DESC, $sformatf(
            "%s: trigger %0d refused with reason %0d", label, trg, reason));
      refused[mode]++;
      progress($sformatf("%s: the fire was refused with reason %0d", label, reason));
      return;
    end
    fire_frame =
        first_frame(sid, (last_segment != null) ? last_segment.first_valid_cycle : begin_cycle);
    fired = fired_after(trg, begin_cycle);
    check(fire_frame != null && mz_parse_frame(fire_frame.data).seq == message_end, $sformatf(
          "%s: the fire frame of trigger %0d follows the message at seq 0x%08x",
          label,
          trg,
          message_end
          ));
    check(fired != null, $sformatf("%s: FIRED of trigger %0d", label, trg));
    if (fired != null) begin
      mz_pkg::evt_fired_b0_t head = fired.beats[0];
      mz_pkg::evt_fired_b1_t tail = fired.beats[1];
      longint unsigned rec = (mode == 0) ? 0 : message_rec + 1;
      check(tail.seq == message_end, $sformatf(
            "%s: FIRED reports seq 0x%08x, expected 0x%08x", label, tail.seq, message_end));
      check(head.rec == rec, $sformatf(
            "%s: FIRED reports record %0d, expected %0d", label, head.rec, rec));
      check(int'(tail.len) == TemplateLen + record_overhead(mode), $sformatf(
            "%s: FIRED reports %0d payload bytes, expected %0d",
            label,
            tail.len,
            TemplateLen + record_overhead(
                mode
            )
            ));
    end
    check(aborted_frames(sid) == 0, $sformatf("%s: no frame of session %0d aborted", label, sid));
    if (fire_frame == null) return;

    // Measure the start against the last segment's last beat
    gap = int'(fire_frame.first_valid_cycle - last_segment.last_beat_cycle);
    if (in_time) begin
      cases[mode]++;
      if (gap > worst[mode]) worst[mode] = gap;
    end else begin
      late_cases[mode]++;
      if (gap > late_worst[mode]) late_worst[mode] = gap;
    end
    if (gap > limit) late[mode]++;
    progress($sformatf(
             "%s: last segment ends at cycle %0d, the fire starts %0d cycles later",
             label,
             last_segment.last_beat_cycle,
             gap
             ));
    check(gap <= limit, $sformatf(
          "%s: the held fire starts %0d cycles after the last segment's last beat, limit %0d",
          label,
          gap,
          limit
          ));
  endtask

  function string figure(int value, int count);
    return (count > 0) ? $sformatf("%0d", value) : "none";
  endfunction

  task body();
    int index = 0;
    int tls_worst = -1;
    int tls_cases = 0;
    int all_late_worst = -1;
    int all_late_cases = 0;

    // One session of each mode with a 30-byte template and a spec = none trigger
    for (int mode = 0; mode < Modes; mode++) begin
      mz_session_cfg cfg = new(id_of(mode));
      cfg.mss = Mss;
      cfg.cwnd_floor = 255;
      if (mode == 0) log_plain(cfg);
      else begin
        cfg.rec_seq = 0;
        tls_session(cfg, mode == 1 ? 2 : 3);
      end
      open_session(cfg);
      worst[mode] = -1;
      late[mode] = 0;
      cases[mode] = 0;
      late_worst[mode] = -1;
      late_cases[mode] = 0;
      refused[mode] = 0;
    end
    for (int mode = 0; mode < Modes; mode++) begin
      plain_template(id_of(mode), id_of(mode), TemplateLen, 256 * mode);
      arm_ok(id_of(mode), id_of(mode), instr_of(mode), 64'd0, 255, mz_pkg::SPEC_NONE, 1'b1,
             mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);
    if (Formal) env.model.open_outcomes = 1'b1;

    // Sweep lengths and tick places with the MAC taking every beat
    env.mac_tx.pace_enable = 1'b0;
    for (int mode = 0; mode < Modes; mode++) begin
      foreach (Lengths[i]) begin
        foreach (Segments[j]) begin
          round(mode, index, Lengths[i], Segments[j], Offsets[j]);
          index++;
          env.wait_cycles(400);
        end
      end
    end
    for (int mode = 0; mode < Modes; mode++) begin
      progress($sformatf(
               "%s: in time %0d started, worst %0d cycles, limit %0d; late %0d started, worst %0d cycles, limit %0d; %0d over their limit, %0d refused",
               mode_names[mode],
               cases[mode],
               worst[mode],
               StartLimit,
               late_cases[mode],
               late_worst[mode],
               LateLimit,
               late[mode],
               refused[mode]
               ));

      // Require a measured start in time on the full build, and in either class on the
      // formal build, whose 4 descriptors make most rounds wait for an ACK
      if (Formal)
        check(cases[mode] + late_cases[mode] > 0, $sformatf(
              "%s: the start was measured", mode_names[mode]));
      else
        check(cases[mode] > 0, $sformatf("%s: the 3-cycle bound was measured", mode_names[mode]));
      if (mode > 0 && worst[mode] > tls_worst) tls_worst = worst[mode];
      if (mode > 0) tls_cases += cases[mode];
      if (late_worst[mode] > all_late_worst) all_late_worst = late_worst[mode];
      all_late_cases += late_cases[mode];
    end

    // Print a class without a measured start as none
    $display("FIGURE held_none_start_plain %s cycles limit %0d", figure(worst[0], cases[0]),
             StartLimit);
    $display("FIGURE held_none_start_tls %s cycles limit %0d", figure(tls_worst, tls_cases),
             StartLimit);
    // Report a class that no round reached as such, not as a figure
    if (all_late_cases > 0)
      $display("FIGURE held_none_start_late %0d cycles limit %0d", all_late_worst, LateLimit);
    else $display("held_none_start: no round started in the late class");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
