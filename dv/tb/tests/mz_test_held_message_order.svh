// Held fire between its session's started message and the next one

class mz_test_held_message_order extends mz_wire_test;
  localparam int Modes = 3;
  localparam int FirstSid = 30;
  localparam int FirstTmpl = 300;
  localparam int FirstTrg = 3000;
  localparam int Mss = 128;
  localparam int TemplateLen = 30;
  // Cycles from the first offer of the first message's last segment to the tick
  localparam int Offsets[4] = '{0, 6, 12, 18};
  // Second message: one segment, or several
  localparam int SecondLens[2] = '{60, 300};
  // Interface guide, Fires and messages: a fire held behind a started message with
  // spec = header starts within 3 cycles of that message's last segment's last beat, as a
  // fire that finds a frame on the wire. The port section lets a fire whose tick ends less
  // than the tick-to-wire limit of 12 cycles before the cycle after that beat leave idle
  // cycles, so the bound of a round is the later of the two.
  localparam int AfterFrame = 3;
  localparam int TickToWire = 12;
  // Beat 6 carries the TCP checksum
  localparam int ChecksumBeat = 6;
  // Frame after the first message: the fire, or the second message
  localparam int FireFirst = 0;
  localparam int SecondFirst = 1;

  string mode_names[Modes] = '{"plain", "AES-128", "AES-256"};
  int worst[Modes];
  int orders[Modes][2];

  function new(mz_tb_env env);
    super.new(env, "held_message_order");
    watchdog_cycles = 800000;
  endfunction

  function int sid_of(int mode);
    return FirstSid + mode;
  endfunction

  function int trg_of(int mode);
    return FirstTrg + mode;
  endfunction

  function logic [31:0] instr_of(int mode);
    return 32'h00d5_0100 + 32'(mode);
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

  // Event of a type and key after a cycle, or null: a trigger for FIRED, a tag for DONE
  function mz_event event_after(mz_pkg::evt_type_e etype, int key, longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype != etype || item.cycle <= after) continue;
      if (etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == key) return item;
      if (etype == mz_pkg::EVT_DONE && int'(item.beats[0][31:16]) == key) return item;
    end
    return null;
  endfunction

  function int fired_count(int trg, longint after);
    int count = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && item.cycle > after &&
          int'(item.beats[0][35:24]) == trg)
        count++;
    end
    return count;
  endfunction

  // Check a message's segments from a sequence number and return its last one, or null.
  // Each segment carries mss bytes but the last, and follows the one ahead on the wire.
  function mz_frame check_message(int sid, logic [31:0] first_seq, int len, longint after,
                                  string what);
    mz_frame previous = null;
    int count = (len + Mss - 1) / Mss;
    for (int k = 0; k < count; k++) begin
      logic [31:0] seq = first_seq + 32'(k * Mss);
      int size = (k == count - 1) ? len - k * Mss : Mss;
      mz_frame_q found = frames_at(sid, seq, after);
      mz_frame frame;
      check(found.size() == 1, $sformatf(
            "%s: segment %0d of %0d at seq 0x%08x is on the wire once, seen %0d times",
            what,
            k + 1,
            count,
            seq,
            found.size()
            ));
      if (found.size() == 0) return null;
      frame = found[0];
      check(mz_parse_frame(frame.data).payload.size() == size, $sformatf(
            "%s: segment %0d carries %0d bytes, saw %0d",
            what,
            k + 1,
            size,
            mz_parse_frame(
                frame.data
            ).payload.size()
            ));
      if (previous != null)
        check(frame.first_valid_cycle > previous.last_beat_cycle, $sformatf(
              "%s: segment %0d (cycle %0d) follows segment %0d (last beat at cycle %0d)",
              what,
              k + 1,
              frame.first_valid_cycle,
              k,
              previous.last_beat_cycle
              ));
      previous = frame;
    end
    return previous;
  endfunction

  task round(int mode, int index, int segments, int offset, int second_len);
    int sid = sid_of(mode);
    int trg = trg_of(mode);
    int first_len = segments * Mss - record_overhead(mode);
    int fire_len = TemplateLen + record_overhead(mode);
    int second_wire = second_len + record_overhead(mode);
    int second_head = (second_wire < Mss) ? second_wire : Mss;
    string label = $sformatf("%s round %0d", mode_names[mode], index);
    logic [31:0] start = env.model.snd_nxt_of(sid);
    logic [31:0] first_end = start + 32'(segments * Mss);
    logic [31:0] total_end = first_end + 32'(fire_len + second_wire);
    logic [31:0] fire_seq;
    logic [31:0] second_start;
    longint begin_cycle = mz_now();
    mz_tick hit = make_tick(instr_of(mode), 64'd1);
    mz_frame last = null;
    mz_frame last_segment;
    mz_frame next_frame;
    mz_frame fire_frame;
    mz_frame second_last;
    mz_frame held_behind;
    mz_frame_q own;
    mz_segment next;
    mz_event fired;
    mz_event first_done;
    mz_event second_done;
    mz_pkg::evt_fired_b1_t tail;
    logic [15:0] first_tag;
    logic [15:0] second_tag;
    longint bound;
    bit in_last;
    int order;
    int fires;
    int gap;

    // Two messages, and a tick while the first one's last segment is on the wire
    progress($sformatf(
             "%s: HOST_SENDs of %0d bytes (%0d segments) and %0d bytes on session %0d, tick %0d cycles into the last segment",
             label,
             first_len,
             segments,
             second_len,
             sid,
             offset
             ));
    send_message(sid, 0, first_len, 2 * index + 32 * mode, first_tag);
    send_message(sid, 2048, second_len, 2 * index + 32 * mode + 1, second_tag);
    for (int i = 0; i < 5000 && last == null; i++) begin
      mz_frame offered;
      env.wait_cycles(1);
      offered = env.mac_tx.current;
      if (offered == null || offered.first_valid_cycle <= begin_cycle) continue;
      if (session_frames(sid, 1'b1, begin_cycle).size() == segments - 1) last = offered;
    end
    check(last != null, $sformatf("%s: the last segment of the first message started", label));
    if (last == null) return;
    env.wait_cycles(offset);
    send_tick(hit);
    expect_ok(first_tag, $sformatf("%s: first HOST_SEND", label));
    expect_ok(second_tag, $sformatf("%s: second HOST_SEND", label));
    for (int i = 0; i < 5000 && event_after(mz_pkg::EVT_FIRED, trg, begin_cycle) == null; i++)
      env.wait_cycles(1);
    drain();

    // The case: the tick ended while the last segment was offered
    in_last = mz_parse_frame(last.data).seq == first_end - 32'(Mss);
    in_last &= hit.last_beat_cycle >= last.first_valid_cycle;
    in_last &= hit.last_beat_cycle <= last.last_beat_cycle;
    check(in_last, $sformatf(
          "%s: tick at cycle %0d within the last segment, cycles %0d to %0d",
          label,
          hit.last_beat_cycle,
          last.first_valid_cycle,
          last.last_beat_cycle
          ));

    // One fire, never refused
    last_segment = frame_ending(sid, first_end, begin_cycle);
    check(last_segment != null, $sformatf("%s: the first message ended on the wire", label));
    if (last_segment == null) return;
    fires = fired_count(trg, begin_cycle);
    fired = event_after(mz_pkg::EVT_FIRED, trg, begin_cycle);
    check(fires == 1, $sformatf("%s: trigger %0d fired once, saw %0d FIRED", label, trg, fires));
    check(refusals_of(trg) == 0, $sformatf("%s: trigger %0d was never refused", label, trg));
    if (fired == null) return;
    tail = fired.beats[1];

    // The message start is decided when the session table reads the second message, which
    // the guide does not tie to the first one's end. The fire goes ahead of the second
    // message if that has not started, and otherwise waits behind all of it.
    next_frame = first_frame(sid, last_segment.first_valid_cycle);
    check(next_frame != null, $sformatf("%s: a frame follows the first message", label));
    if (next_frame == null) return;
    next = mz_parse_frame(next_frame.data);
    if (next.seq == first_end && next.payload.size() == fire_len) order = FireFirst;
    else if (next.seq == first_end && next.payload.size() == second_head) order = SecondFirst;
    else begin
      check(1'b0, $sformatf(
            "%s: the frame after the first message is the fire (%0d bytes) or the second message (%0d bytes) at seq 0x%08x, saw 0x%08x and %0d bytes",
            label,
            fire_len,
            second_head,
            first_end,
            next.seq,
            next.payload.size()
            ));
      return;
    end
    orders[mode][order]++;
    if (order == FireFirst) begin
      fire_seq = first_end;
      second_start = first_end + 32'(fire_len);
    end else begin
      fire_seq = first_end + 32'(second_wire);
      second_start = first_end;
    end
    progress($sformatf(
             "%s: the %s follows the first message",
             label,
             order == FireFirst ? "fire" : "second message"
             ));

    // The second message carries its bytes from where the order puts it
    second_last = check_message(
        sid,
        second_start,
        second_wire,
        last_segment.first_valid_cycle,
        $sformatf(
            "%s: second message", label)
    );
    if (second_last == null) return;
    held_behind = (order == FireFirst) ? last_segment : second_last;

    // The fire's frame and FIRED carry the end of the message it waited behind
    own = frames_at(sid, fire_seq, last_segment.first_valid_cycle);
    check(own.size() == 1, $sformatf(
          "%s: the fire's frame at seq 0x%08x is on the wire once, seen %0d times",
          label,
          fire_seq,
          own.size()
          ));
    if (own.size() == 0) return;
    fire_frame = own[0];
    check(mz_parse_frame(fire_frame.data).payload.size() == fire_len, $sformatf(
          "%s: the fire's frame carries %0d bytes, saw %0d",
          label,
          fire_len,
          mz_parse_frame(
              fire_frame.data
          ).payload.size()
          ));
    check(tail.seq == fire_seq, $sformatf(
          "%s: FIRED reports seq 0x%08x, expected 0x%08x", label, tail.seq, fire_seq));
    check(fired.cycle > fire_frame.first_valid_cycle + ChecksumBeat, $sformatf(
          "%s: FIRED (cycle %0d) comes after the fire frame's checksum beat (frame from cycle %0d)",
          label,
          fired.cycle,
          fire_frame.first_valid_cycle
          ));
    check(
        first_frame(sid, held_behind.first_valid_cycle) == fire_frame, $sformatf(
        "%s: the fire's frame is the session's next frame after the message it waited behind", label
        ));

    // The held fire starts right behind that message's last segment
    gap   = int'(fire_frame.first_valid_cycle - held_behind.last_beat_cycle);
    bound = held_behind.last_beat_cycle + AfterFrame;
    if (hit.last_beat_cycle + TickToWire > bound) bound = hit.last_beat_cycle + TickToWire;
    if (bound == held_behind.last_beat_cycle + AfterFrame && gap > worst[mode]) worst[mode] = gap;
    progress($sformatf(
             "%s: the %s message ends at cycle %0d, tick at %0d, the fire starts %0d cycles later (bound %0d)",
             label,
             order == FireFirst ? "first" : "second",
             held_behind.last_beat_cycle,
             hit.last_beat_cycle,
             gap,
             bound - held_behind.last_beat_cycle
             ));
    check(fire_frame.first_valid_cycle > held_behind.last_beat_cycle, $sformatf(
          "%s: the held fire (cycle %0d) follows the last beat of the %s message (cycle %0d)",
          label,
          fire_frame.first_valid_cycle,
          order == FireFirst ? "first" : "second",
          held_behind.last_beat_cycle
          ));
    check(fire_frame.first_valid_cycle <= bound, $sformatf(
          "%s: the held fire starts at cycle %0d, %0d cycles after the last beat of the %s message, bound cycle %0d",
          label,
          fire_frame.first_valid_cycle,
          gap,
          order == FireFirst ? "first" : "second",
          bound
          ));

    // Interface guide, port: a host message starts only when no fire of its session is
    // before its checksum beat
    if (order == FireFirst) begin
      mz_frame_q second_frames = frames_at(sid, second_start, begin_cycle);
      if (second_frames.size() > 0)
        check(second_frames[0].first_valid_cycle > fire_frame.first_valid_cycle + ChecksumBeat,
              $sformatf(
              "%s: the second message's first segment (cycle %0d) follows the fire frame's checksum beat (frame from cycle %0d)",
              label,
              second_frames[0].first_valid_cycle,
              fire_frame.first_valid_cycle
              ));
    end

    // Both orders end the session at the same sequence number
    check(frame_ending(sid, total_end, begin_cycle) != null, $sformatf(
          "%s: the session's last frame ends at 0x%08x", label, total_end));
    check(env.model.snd_nxt_of(sid) == total_end, $sformatf(
          "%s: the model ends the session at 0x%08x, expected 0x%08x",
          label,
          env.model.snd_nxt_of(
              sid
          ),
          total_end
          ));

    // The first message completes ahead of the second
    first_done  = event_after(mz_pkg::EVT_DONE, int'(first_tag), begin_cycle);
    second_done = event_after(mz_pkg::EVT_DONE, int'(second_tag), begin_cycle);
    check(first_done != null && second_done != null, $sformatf(
          "%s: both HOST_SENDs completed", label));
    if (first_done != null && second_done != null)
      check(first_done.cycle < second_done.cycle, $sformatf(
            "%s: DONE of the first message (cycle %0d) before that of the second (cycle %0d)",
            label,
            first_done.cycle,
            second_done.cycle
            ));
  endtask

  task body();
    int index = 0;
    int overall = -1;

    // One session of each mode with a 30-byte template and a trigger
    for (int mode = 0; mode < Modes; mode++) begin
      mz_session_cfg cfg = new(sid_of(mode));
      cfg.mss = Mss;
      cfg.cwnd_floor = 255;
      if (mode == 0) log_plain(cfg);
      else begin
        cfg.rec_seq = 0;
        tls_session(cfg, mode == 1 ? 2 : 3);
      end
      open_session(cfg);
      worst[mode] = -1;
      orders[mode][FireFirst] = 0;
      orders[mode][SecondFirst] = 0;
    end
    for (int mode = 0; mode < Modes; mode++) begin
      plain_template(FirstTmpl + mode, sid_of(mode), TemplateLen, 256 * mode);
      arm_ok(trg_of(mode), FirstTmpl + mode, instr_of(mode), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);

    // The MAC takes every beat
    env.mac_tx.pace_enable = 1'b0;
    for (int mode = 0; mode < Modes; mode++)
      foreach (Offsets[i])
        foreach (SecondLens[j]) begin
          round(mode, index, 3 + (index % 2), Offsets[i], SecondLens[j]);
          index++;
          env.wait_cycles(400);
        end
    for (int mode = 0; mode < Modes; mode++) begin
      progress($sformatf(
               "%s: %0d rounds with the fire first, %0d with the second message first",
               mode_names[mode],
               orders[mode][FireFirst],
               orders[mode][SecondFirst]
               ));
      progress($sformatf(
               "%s: worst held fire start %0d cycles, ticks at least %0d cycles ahead",
               mode_names[mode],
               worst[mode],
               TickToWire
               ));
      if (worst[mode] > overall) overall = worst[mode];
    end
    $display("FIGURE held_message_order %0d cycles limit %0d", overall, AfterFrame);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
