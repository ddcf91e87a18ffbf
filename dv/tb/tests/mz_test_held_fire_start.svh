// Start of a fire held behind its own session's message

class mz_test_held_fire_start extends mz_wire_test;
  localparam int Modes = 3;
  localparam int FirstSid = 20;
  localparam int OlderSid = 23;
  localparam int YoungerSid = 24;
  localparam int FirstTmpl = 200;
  localparam int FirstTrg = 2000;
  localparam int Mss = 128;
  localparam int TemplateLen = 30;
  // Cycles from the first offer of the message's second segment to the tick, one round each
  localparam int Offsets[7] = '{0, 3, 6, 9, 12, 15, 18};
  // Interface guide, The fire path: a fire that finds a frame on the wire starts within
  // 3 cycles of that frame's last beat
  localparam int AfterFrame = 3;

  string mode_names[Modes] = '{"plain", "AES-128", "AES-256"};
  int worst[Modes];

  function new(mz_tb_env env);
    super.new(env, "held_fire_start");
    watchdog_cycles = 600000;
  endfunction

  function int sid_of(int mode);
    return FirstSid + mode;
  endfunction

  // Triggers of one mode: the held session alone, then the older neighbour, the held
  // session and the younger neighbour on a shared instrument, armed in that order
  function int alone_trg(int mode);
    return FirstTrg + 8 * mode;
  endfunction

  function int older_trg(int mode);
    return FirstTrg + 8 * mode + 1;
  endfunction

  function int shared_trg(int mode);
    return FirstTrg + 8 * mode + 2;
  endfunction

  function int younger_trg(int mode);
    return FirstTrg + 8 * mode + 3;
  endfunction

  function logic [31:0] alone_instr(int mode);
    return 32'h00d4_0100 + 32'(mode);
  endfunction

  function logic [31:0] shared_instr(int mode);
    return 32'h00d4_0200 + 32'(mode);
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

  task round(int mode, int index, int offset, int len, bit shared);
    int sid = sid_of(mode);
    int trg = shared ? shared_trg(mode) : alone_trg(mode);
    string label = $sformatf("%s round %0d", mode_names[mode], index);
    logic [31:0] start = env.model.snd_nxt_of(sid);
    logic [31:0] message_end = start + 32'(len + ((mode == 0) ? 0 : 22));
    longint begin_cycle = mz_now();
    mz_tick hit = make_tick(shared ? shared_instr(mode) : alone_instr(mode), 64'd1);
    mz_frame second = null;
    mz_frame last_segment;
    mz_frame fire_frame;
    mz_event fired;
    logic [15:0] tag;
    bit in_second;
    int gap;

    // The message, and a tick while its second segment is on the wire
    progress($sformatf(
             "%s: HOST_SEND of %0d bytes on session %0d, tick %0d cycles into segment 2%s",
             label,
             len,
             sid,
             offset,
             shared ? ", neighbours hit too" : ""
             ));
    send_message(sid, 4096 + 1024 * (index % 4), len, index + 16 * mode, tag);
    for (int i = 0; i < 5000 && second == null; i++) begin
      mz_frame offered;
      env.wait_cycles(1);
      offered = env.mac_tx.current;
      if (offered == null || offered.first_valid_cycle <= begin_cycle) continue;
      if (session_frames(sid, 1'b1, begin_cycle).size() == 1) second = offered;
    end
    check(second != null, $sformatf("%s: the second segment started", label));
    if (second == null) return;
    env.wait_cycles(offset);
    send_tick(hit);
    expect_ok(tag, $sformatf("%s: HOST_SEND", label));
    for (int i = 0; i < 5000 && fired_after(trg, begin_cycle) == null; i++) env.wait_cycles(1);
    drain();

    // The case: the tick ended while the second segment was offered
    in_second = mz_parse_frame(second.data).seq == start + 32'(Mss);
    in_second &= hit.last_beat_cycle >= second.first_valid_cycle;
    in_second &= hit.last_beat_cycle <= second.last_beat_cycle;
    check(in_second, $sformatf(
          "%s: tick at cycle %0d within the second segment, cycles %0d to %0d",
          label,
          hit.last_beat_cycle,
          second.first_valid_cycle,
          second.last_beat_cycle
          ));

    // The fire follows the message's last segment within the bound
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
    if (last_segment == null || fire_frame == null) return;
    gap = int'(fire_frame.first_valid_cycle - last_segment.last_beat_cycle);
    if (gap > worst[mode]) worst[mode] = gap;
    progress($sformatf(
             "%s: last segment ends at cycle %0d, the fire starts %0d cycles later",
             label,
             last_segment.last_beat_cycle,
             gap
             ));
    check(gap <= AfterFrame, $sformatf(
          "%s: the held fire starts %0d cycles after the last segment's last beat, limit %0d",
          label,
          gap,
          AfterFrame
          ));
    if (!shared) return;

    // Hits of one tick leave in arming order, and the held hit holds back neither its
    // older nor its younger neighbour
    begin
      mz_frame older = first_frame(OlderSid, hit.last_beat_cycle);
      mz_frame younger = first_frame(YoungerSid, hit.last_beat_cycle);
      check(older != null && younger != null, $sformatf("%s: both neighbours fired", label));
      if (older == null || younger == null) return;
      check(older.first_valid_cycle < younger.first_valid_cycle, $sformatf(
            "%s: the older neighbour's fire (cycle %0d) leaves before the younger one's (%0d)",
            label,
            older.first_valid_cycle,
            younger.first_valid_cycle
            ));
      check(younger.first_valid_cycle < last_segment.first_valid_cycle, $sformatf(
            "%s: the younger neighbour's fire (cycle %0d) is not held behind the message (cycle %0d)",
            label,
            younger.first_valid_cycle,
            last_segment.first_valid_cycle
            ));
      check(older.first_valid_cycle < fire_frame.first_valid_cycle, $sformatf(
            "%s: the held fire (cycle %0d) does not pass the older neighbour's fire (cycle %0d)",
            label,
            fire_frame.first_valid_cycle,
            older.first_valid_cycle
            ));
    end
  endtask

  task body();
    mz_session_cfg older = new(OlderSid);
    mz_session_cfg younger = new(YoungerSid);
    int index = 0;
    int overall = -1;

    // One session of each mode, and two plain neighbours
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
    older.mss   = Mss;
    younger.mss = Mss;
    log_plain(older);
    log_plain(younger);
    open_session(older);
    open_session(younger);

    // 30-byte templates without fields, and the triggers in arming order
    for (int mode = 0; mode < Modes; mode++)
      plain_template(FirstTmpl + mode, sid_of(mode), TemplateLen, 256 * mode);
    plain_template(FirstTmpl + Modes, OlderSid, TemplateLen, 256 * Modes);
    plain_template(FirstTmpl + Modes + 1, YoungerSid, TemplateLen, 256 * (Modes + 1));
    for (int mode = 0; mode < Modes; mode++) begin
      arm_ok(alone_trg(mode), FirstTmpl + mode, alone_instr(mode), 64'd0, 255, mz_pkg::SPEC_HEADER,
             1'b1, mz_pkg::COND_ANY);
      arm_ok(older_trg(mode), FirstTmpl + Modes, shared_instr(mode), 64'd0, 255,
             mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      arm_ok(shared_trg(mode), FirstTmpl + mode, shared_instr(mode), 64'd0, 255,
             mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      arm_ok(younger_trg(mode), FirstTmpl + Modes + 1, shared_instr(mode), 64'd0, 255,
             mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);

    // The MAC takes every beat
    env.mac_tx.pace_enable = 1'b0;
    for (int mode = 0; mode < Modes; mode++)
      foreach (Offsets[i]) begin
        int len = 600 + int'(env.prng.range(400, 0));
        round(mode, index, Offsets[i], len, i % 2 == 1);
        index++;
        env.wait_cycles(400);
      end
    for (int mode = 0; mode < Modes; mode++) begin
      progress($sformatf("%s: worst held fire start %0d cycles", mode_names[mode], worst[mode]));
      if (worst[mode] > overall) overall = worst[mode];
    end
    $display("FIGURE held_fire_start %0d cycles limit %0d", overall, AfterFrame);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
