// Start of a spec = none fire held behind its own session's message

class mz_test_held_fire_none extends mz_wire_test;
  localparam int Modes = 3;
  localparam bit Formal = mz_pkg::CfgSessions == 4;
  localparam int FirstSid = Formal ? 1 : 40;
  localparam int FirstTmpl = Formal ? 1 : 400;
  localparam int FirstTrg = Formal ? 1 : 4000;
  localparam int Mss = 128;
  localparam int TemplateLen = 30;
  // Cycles from the first offer of the segment to the tick, and the segments swept: the
  // second one and the last one
  localparam int SecondOffsets[4] = '{0, 6, 12, 18};
  localparam int LastOffsets[3] = '{0, 3, 6};
  // Interface guide, Fires and messages: a held fire starts within 3 cycles of the last
  // segment's last beat, on a plain and on a TLS session
  localparam int PlainLimit = 3;
  localparam int TlsLimit = 3;
  // A tick ends at least the tick-to-wire limit of 12 cycles before the last segment's last
  // beat, so that its hit is seen while the segment is on the wire
  localparam int TickToWire = 12;

  string mode_names[Modes] = '{"plain", "AES-128", "AES-256"};
  int worst[Modes];

  function new(mz_tb_env env);
    super.new(env, "held_fire_none");
    watchdog_cycles = 800000;
  endfunction

  function int sid_of(int mode);
    return FirstSid + mode;
  endfunction

  function int trg_of(int mode);
    return FirstTrg + mode;
  endfunction

  function logic [31:0] instr_of(int mode);
    return 32'h00d6_0100 + 32'(mode);
  endfunction

  function int limit_of(int mode);
    return (mode == 0) ? PlainLimit : TlsLimit;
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

  // One message of whole segments, and a tick into its second or last segment
  task round(int mode, int index, int segments, bit in_last, int offset);
    int sid = sid_of(mode);
    int trg = trg_of(mode);
    int len = segments * Mss - record_overhead(mode);
    int target = in_last ? segments : 2;
    string label = $sformatf("%s round %0d", mode_names[mode], index);
    logic [31:0] start = env.model.snd_nxt_of(sid);
    logic [31:0] message_end = start + 32'(segments * Mss);
    longint begin_cycle = mz_now();
    mz_tick hit = make_tick(instr_of(mode), 64'd1);
    mz_frame target_frame = null;
    mz_frame last_segment;
    mz_frame fire_frame;
    mz_event fired;
    logic [15:0] tag;
    bit in_target;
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
    send_message(sid, Formal ? 512 * (index % 2) : 4096 + 1024 * (index % 2), len,
                 index + 16 * mode, tag);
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
    for (int i = 0; i < 5000 && fired_after(trg, begin_cycle) == null; i++) env.wait_cycles(1);
    drain();

    // The case: the tick ended while the segment was offered, and in the last segment early
    // enough for its hit to be held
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

    // The fire follows the message's last segment within the limit
    last_segment = frame_ending(sid, message_end, begin_cycle);
    fire_frame =
        first_frame(sid, (last_segment != null) ? last_segment.first_valid_cycle : begin_cycle);
    fired = fired_after(trg, begin_cycle);
    check(last_segment != null, $sformatf("%s: the message ended on the wire", label));
    check(fired != null && fire_frame != null && mz_parse_frame(fire_frame.data).seq == message_end,
          $sformatf("%s: trigger %0d fired at the message end 0x%08x", label, trg, message_end));
    if (fired != null) begin
      mz_pkg::evt_fired_b1_t tail = fired.beats[1];
      check(tail.seq == message_end, $sformatf(
            "%s: FIRED reports seq 0x%08x, expected 0x%08x", label, tail.seq, message_end));
    end
    check(refusals_of(trg) == 0, $sformatf("%s: trigger %0d was never refused", label, trg));
    check(aborted_frames(sid) == 0, $sformatf("%s: no frame of session %0d aborted", label, sid));
    if (last_segment == null || fire_frame == null) return;
    gap = int'(fire_frame.first_valid_cycle - last_segment.last_beat_cycle);
    if (gap > worst[mode]) worst[mode] = gap;
    progress($sformatf(
             "%s: last segment ends at cycle %0d, the fire starts %0d cycles later",
             label,
             last_segment.last_beat_cycle,
             gap
             ));
    check(gap <= limit_of(mode), $sformatf(
          "%s: the held fire starts %0d cycles after the last segment's last beat, limit %0d",
          label,
          gap,
          limit_of(
              mode
          )
          ));
  endtask

  task body();
    int index = 0;
    int overall = -1;

    // One session of each mode with a 30-byte template and a spec = none trigger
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
    end
    for (int mode = 0; mode < Modes; mode++) begin
      plain_template(FirstTmpl + mode, sid_of(mode), TemplateLen, 256 * mode);
      arm_ok(trg_of(mode), FirstTmpl + mode, instr_of(mode), 64'd0, 255, mz_pkg::SPEC_NONE, 1'b1,
             mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);

    // The MAC takes every beat
    env.mac_tx.pace_enable = 1'b0;
    // The formal build keeps 4 descriptors a session, one of them for a committed segment,
    // so a fire behind a longer message would find none free: it sends one-segment
    // messages and ticks into that segment
    for (int mode = 0; mode < Modes; mode++) begin
      if (!Formal) begin
        foreach (SecondOffsets[i]) begin
          round(mode, index, 4 + int'(env.prng.range(3, 0)), 1'b0, SecondOffsets[i]);
          index++;
          env.wait_cycles(400);
        end
      end
      foreach (LastOffsets[i]) begin
        round(mode, index, Formal ? 1 : 3 + int'(env.prng.range(3, 0)), 1'b1, LastOffsets[i]);
        index++;
        env.wait_cycles(400);
      end
    end
    for (int mode = 0; mode < Modes; mode++) begin
      progress($sformatf(
               "%s: worst held fire start %0d cycles, limit %0d",
               mode_names[mode],
               worst[mode],
               limit_of(
                   mode
               )
               ));
      if (mode > 0 && worst[mode] > overall) overall = worst[mode];
    end
    $display("FIGURE held_fire_none_plain %0d cycles limit %0d", worst[0], PlainLimit);
    $display("FIGURE held_fire_none %0d cycles limit %0d", overall, TlsLimit);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
