// Fire beside the drop of a stopped session's host segments

class mz_test_drop_beside_fire extends mz_tcp_test;
  localparam int FireSid = 0;
  localparam int SendSid = 1;
  localparam logic [31:0] Instr = 32'h0000_8800;
  localparam int Trigger = 1;
  localparam int Template = 0;
  localparam int TemplateOffset = 0;
  localparam int MessageOffset = 256;
  // Register reset values (the guide, Registers)
  localparam int FireWaitLimit = 2000;
  // Tick to wire on an idle port with spec = header (the guide, The fire path)
  localparam int TickToWire = 12;
  // A duplicate ACK on an idle port follows the out-of-order segment's last beat within
  // 200 cycles (the guide, Receive path)
  localparam int DupAckBound = 200;
  // A session stops 22 cycles after the last beat of an in-window RST (the guide, Handback)
  localparam int StopDelay = 22;
  // Longest frame: 1,460 payload bytes, 54 header bytes, 12 timestamp bytes and 4 of 802.1Q
  localparam int LongestFrameBeats = (1460 + 54 + 12 + 4 + 7) / 8;
  // Longest fire frame: 278 payload bytes behind the same headers
  localparam int LongestFireBeats = (278 + 54 + 12 + 4 + 7) / 8;
  // The guide gives no figure for a FIRED event after its frame's last beat. The test allows
  // the 64 cycles the guide's handback bound gives the path from the frame builder to the
  // event stream.
  localparam int EventAllowance = 64;
  // A hit reaches the session table 4 cycles after its tick's last beat and waits there at
  // most FIRE_WAIT_LIMIT cycles before STALE. A fire taken for the frame builder finds at
  // most one frame on the wire, starts within 3 cycles of its last beat, and sends at most
  // the longest fire frame before its event.
  localparam int HitBound = 4 + FireWaitLimit + LongestFrameBeats + 3 + LongestFireBeats +
      EventAllowance;

  int mss;
  int length;
  mz_session_cfg keys;
  mz_session_cfg fire_cfg;
  longint fire_since;
  int rounds_run;
  int failed_rounds;
  string failed_text[$];

  function new(mz_tb_env env);
    super.new(env, "drop_beside_fire");
    watchdog_cycles = 3000000;
  endfunction

  // Every whole frame of a session after a cycle, data and control, in wire order
  function mz_frame_q wire_frames(int sid, longint after);
    mz_frame_q found;
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.aborted || frame.first_valid_cycle <= after) continue;
      if (of_session(mz_parse_frame(frame.data), sid)) found.push_back(frame);
    end
    return found;
  endfunction

  // IP IDs of one session's frames advance by one a frame from the install's ip_id
  function void check_ip_ids(int sid, logic [15:0] first, longint after, string what);
    mz_frame_q frames = wire_frames(sid, after);
    logic [15:0] expected = first;
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      check(segment.ip_id == expected, $sformatf(
            "%s: frame %0d of session %0d at cycle %0d has IP ID 0x%04x, expected 0x%04x",
            what,
            frames[i].index,
            sid,
            frames[i].first_valid_cycle,
            segment.ip_id,
            expected
            ));
      expected = segment.ip_id + 16'd1;
    end
  endfunction

  // First FIRED or REFUSED event of the trigger after a cycle, or null
  function mz_event outcome_after(longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if ((item.etype == mz_pkg::EVT_FIRED || item.etype == mz_pkg::EVT_REFUSED) &&
          int'(item.beats[0][35:24]) == Trigger && item.cycle > after)
        return item;
    end
    return null;
  endfunction

  function mz_event handback_after(int sid, longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_HANDBACK && int'(item.beats[0][21:16]) == sid &&
          item.cycle > after)
        return item;
    end
    return null;
  endfunction

  // Let the engine go quiet for a shorter span than drain, to keep the sweep short
  task settle();
    int quiet = 0;
    for (int i = 0; i < 3000 && quiet < 80; i++) begin
      env.wait_cycles(1);
      if (env.mac_tx.vif.tvalid || env.host.evt.tvalid || env.mac_rx.backlog() > 0) quiet = 0;
      else quiet++;
    end
  endtask

  // Wait for the outcome of a hit and check it against the hit bound
  task expect_outcome(mz_tick hit, string what, output mz_event outcome);
    outcome = null;
    for (int i = 0; i < HitBound + 100 && outcome == null; i++) begin
      env.wait_cycles(1);
      outcome = outcome_after(hit.last_beat_cycle);
    end
    check(outcome != null && outcome.cycle - hit.last_beat_cycle <= HitBound, $sformatf(
          "%s: hit resolved within %0d cycles of the tick's last beat at %0d, saw %s",
          what,
          HitBound,
          hit.last_beat_cycle,
          (outcome == null) ? "nothing" : $sformatf(
              "%s at %0d", outcome.etype.name(), outcome.cycle
          )
          ));
  endtask

  // Session 0 with a 1-byte template on one trigger
  task setup();
    mz_bytes_t body;
    mz_patch_cfg none[$];
    logic [15:0] tag;
    fire_cfg = new(FireSid);
    fire_cfg.mode = mz_pkg::MODE_TCP;
    open_session(fire_cfg);
    fire_since = mz_now();
    body.push_back(8'h41);
    template_load(Template, FireSid, body, none, TemplateOffset, tag);
    expect_ok(tag, "TMPL_LOAD of the 1-byte template");
    arm_ok(Trigger, Template, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
  endtask

  // Reset and set up again after a failed round, so that the next round starts clean
  task restart();
    bit ready;
    failures += env.scoreboard.mismatches;
    progress("reset after a failed round");
    env.apply_reset(8);
    env.wait_ready(ready);
    check(ready, "engine ready after the reset");
    write_reg(12'h008, 32'h1);
    setup();
  endtask

  // One stop of the sending session beside one tick, then a tick and a duplicate ACK on a
  // quiet engine
  task round(int index, int rst_delay, int tick_delay);
    mz_session_cfg cfg = new(SendSid);
    mz_tick meeting = make_tick(Instr, 64'(2 * index));
    mz_tick later = make_tick(Instr, 64'(2 * index + 1));
    mz_event outcome;
    mz_event handed;
    mz_event done;
    mz_frame_q sent;
    mz_frame_q fire_frames;
    mz_peer_session peer;
    logic [15:0] tag;
    logic [31:0] start_seq;
    longint message_cycle;
    longint rst_end;
    longint stop_from;
    longint latency;
    longint ooo_end;
    int rst_index;
    int ooo_index;
    int partial;
    int failures_before = failures + env.scoreboard.mismatches;
    bit whole;
    string what;

    cfg.mode = keys.mode;
    cfg.key = keys.key;
    cfg.iv = keys.iv;
    cfg.mss = mss;
    cfg.rec_seq = 0;
    cfg.snd_nxt = 32'h7000_0000 + 32'(index) * 32'h0100_0000;
    cfg.local_port = 16'd43000 + 16'(index);
    open_session(cfg);
    env.peer.suspend_acks(SendSid, 1'b0);
    settle();

    // HOST_SEND, then the RST and the tick at their offsets
    message_cycle = mz_now();
    start_seq = cfg.snd_nxt;
    send_message(SendSid, MessageOffset, length, index, tag);
    env.wait_cycles(rst_delay);
    rst_index = env.mac_rx.queued;
    fork
      begin
        if (tick_delay < 0) env.wait_cycles(-tick_delay);
        env.peer.suspend_acks(SendSid, 1'b1);
        env.peer.send_rst(SendSid);
      end
      begin
        if (tick_delay > 0) env.wait_cycles(tick_delay);
        send_tick(meeting);
      end
    join
    rst_end = -1;
    for (int i = 0; i < 2000 && rst_end < 0; i++) begin
      env.wait_cycles(1);
      rst_end = rx_end_cycle(rst_index);
    end
    what = $sformatf(
        "round %0d (RST %0d cycles after the HOST_SEND, tick's last beat %0d cycles after the RST's)",
        index,
        rst_delay,
        meeting.last_beat_cycle - rst_end
    );
    check(rst_end >= 0, $sformatf("%s: RST taken", what));

    // The hit beside the stop
    expect_outcome(meeting, {what, ", tick beside the stop"}, outcome);

    // HANDBACK and HOST_SEND completion
    handed = null;
    for (int i = 0; i < 4000 && handed == null; i++) begin
      env.wait_cycles(1);
      handed = handback_after(SendSid, message_cycle);
    end
    check(handed != null, $sformatf("%s: HANDBACK after the RST", what));
    wait_done(tag, done);
    check(done != null, $sformatf("%s: HOST_SEND completed", what));
    settle();
    if (handed != null && done != null && rst_end >= 0) begin
      // The guide bounds the HANDBACK by ceil(mss / 8) + 64 cycles from the latest of the
      // RST's last beat, the last beat of a frame of the session on the wire and the DDR
      // response of its last ring write. Frames of the session allow their ring lines and the
      // testbench DDR's longest write latency, and a frame of another session on the wire at
      // the stop is waited for as well.
      sent = wire_frames(SendSid, message_cycle);
      stop_from = rst_end;
      foreach (sent[i]) begin
        longint last = sent[i].last_beat_cycle + (mss + 15) / 16 + 1 + env.ddr.write_latency_max;
        if (last > stop_from) stop_from = last;
      end
      foreach (env.mac_tx.history[i]) begin
        mz_frame frame = env.mac_tx.history[i];
        if (frame.first_valid_cycle <= rst_end + StopDelay && frame.last_beat_cycle > stop_from)
          stop_from = frame.last_beat_cycle;
      end
      check(handed.cycle <= stop_from + (mss + 7) / 8 + 64, $sformatf(
            "%s: HANDBACK at %0d, %0d cycles after the RST's last beat, limit %0d",
            what,
            handed.cycle,
            handed.cycle - rst_end,
            stop_from + (mss + 7) / 8 + 64 - rst_end
            ));
      partial = 0;
      foreach (sent[i]) partial += mz_parse_frame(sent[i].data).payload.size();
      whole = partial == length + 22;
      check(handed.beats[0][27:24] == 4'd1, $sformatf("%s: HANDBACK reason RST", what));
      check(handed.beats[1][111:96] == (whole ? 16'd0 : 16'(partial)), $sformatf(
            "%s: partial_bytes %0d with %0d bytes sent", what, handed.beats[1][111:96], partial));
      check(handed.beats[0][63:32] == start_seq + 32'(partial), $sformatf(
            "%s: snd_nxt 0x%08x after %0d bytes sent", what, handed.beats[0][63:32], partial));
      check(handed.beats[1][63:0] == 64'((partial > 0) ? 1 : 0), $sformatf(
            "%s: rec_seq %0d with %0d bytes sent", what, handed.beats[1][63:0], partial));
      if (whole) check(done.beats[0][47:40] == mz_pkg::ST_OK, $sformatf("%s: HOST_SEND OK", what));
      else
        check(
            done.beats[0][47:40] == mz_pkg::ST_HANDED_BACK && done.beats[0][79:64] == 16'(partial),
            $sformatf(
            "%s: HOST_SEND completed with HANDED_BACK and %0d bytes, saw status 0x%02x detail %0d",
            what,
            partial,
            done.beats[0][47:40],
            done.beats[0][79:64]
            ));
      check_ip_ids(SendSid, cfg.ip_id, message_cycle - 1, what);
      progress($sformatf(
               "%s: %0d bytes sent, hit %s %0d cycles after the tick, HANDBACK %0d cycles after the RST",
               what,
               partial,
               (outcome == null) ? "unresolved" : outcome.etype.name(),
               (outcome == null) ? -1 : outcome.cycle - meeting.last_beat_cycle,
               handed.cycle - rst_end
               ));
    end

    // A tick on a quiet engine
    send_tick(later);
    expect_outcome(later, {what, ", later tick"}, outcome);
    latency = latency_since(later, FireSid);
    check(latency >= 0 && latency <= TickToWire, $sformatf(
          "%s: later tick's frame %0d cycles after its last beat, limit %0d",
          what,
          latency,
          TickToWire
          ));

    // A duplicate ACK on a quiet engine
    settle();
    peer = env.peer.by_sid(FireSid);
    ooo_index = env.mac_rx.queued;
    peer_segment(FireSid, TcpFlagAck | TcpFlagPsh, peer.snd_nxt + 32'd100, pattern(20, index));
    ooo_end = -1;
    for (int i = 0; i < 2000 && ooo_end < 0; i++) begin
      env.wait_cycles(1);
      ooo_end = rx_end_cycle(ooo_index);
    end
    for (int i = 0; i < DupAckBound + 50; i++) env.wait_cycles(1);
    latency = -1;
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment = mz_parse_frame(frame.data);
      if (latency < 0 && ooo_end >= 0 && frame.first_valid_cycle > ooo_end && !frame.aborted &&
          of_session(
              segment, FireSid
          ) && segment.payload.size() == 0)
        latency = frame.first_valid_cycle - ooo_end;
    end
    check(latency >= 0 && latency <= DupAckBound, $sformatf(
          "%s: duplicate ACK %0d cycles after the out-of-order segment, limit %0d",
          what,
          latency,
          DupAckBound
          ));
    check_ip_ids(FireSid, fire_cfg.ip_id, fire_since, what);
    settle();

    rounds_run++;
    if (failures + env.scoreboard.mismatches != failures_before) begin
      failed_rounds++;
      failed_text.push_back(what);
      restart();
    end
  endtask

  // Rounds at evenly spaced tick delays
  task sweep(int rst_delay, int first, int last, int step);
    for (int delay = first; delay <= last; delay += step) begin
      round(rounds_run, rst_delay, delay);
    end
  endtask

  task body();
    int first_delay;
    int last_delay;
    int step;
    keys = new(SendSid);
    tls_session(keys, 1);
    check(keys.mode == mz_pkg::MODE_AES256, "session keys for AES-256");
    // A 3,000-byte message in segments of 1,000 at full size. The formal build's 1 KiB host
    // buffer takes 700 bytes in segments of 300.
    if (mz_pkg::CfgHostBufBytes >= 4096) begin
      mss = 1000;
      length = 3000;
    end else begin
      mss = 300;
      length = 700;
    end
    env.mac_tx.pace_enable = 1'b0;
    setup();

    // Cycles from the HOST_SEND's write response to the RST, and from the RST to the tick.
    // The tick delays step finely where the hit reaches the frame builder about when the
    // stopped session's first segments are dropped or the last one is, and coarsely between,
    // where the hit waits for the same drops. +STEP sweeps evenly from +FIRST_DELAY to
    // +LAST_DELAY with the RST at the write response instead.
    if ($value$plusargs("STEP=%d", step)) begin
      if (!$value$plusargs("FIRST_DELAY=%d", first_delay)) first_delay = -10;
      if (!$value$plusargs("LAST_DELAY=%d", last_delay)) last_delay = 118;
      sweep(0, first_delay, last_delay, step);
    end else if (mz_pkg::CfgHostBufBytes >= 4096) begin
      sweep(0, -10, 24, 2);
      sweep(0, 30, 90, 15);
      sweep(0, 96, 120, 2);
    end else begin
      sweep(0, -10, -2, 8);
      sweep(0, 6, 24, 2);
      sweep(0, 30, 60, 15);
      sweep(0, 64, 82, 2);
      sweep(23, -45, -45, 1);
      sweep(23, -36, -18, 2);
      sweep(23, -10, 40, 25);
      sweep(23, 42, 60, 2);
    end
    progress($sformatf("%0d rounds, %0d failed", rounds_run, failed_rounds));
    foreach (failed_text[i]) progress({"failed: ", failed_text[i]});
    check_capture();
  endtask
endclass
