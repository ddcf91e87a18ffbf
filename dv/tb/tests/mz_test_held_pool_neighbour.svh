// Fires held behind a message do not hold another session's fire

class mz_test_held_pool_neighbour extends mz_tcp_test;
  localparam int SidA = 48;
  localparam int SidB = 49;
  localparam logic [31:0] InstrA = 32'h00f40000;
  localparam logic [31:0] InstrB = 32'h00f50000;
  localparam int TriggersA = 5;
  // Interface guide, Refusals: places of one session's fires held behind its message
  localparam int HeldPlaces = 4;
  localparam int MessageLen = 1008;
  // Interface guide, The fire path: a fire whose tick ended at least the tick-to-wire
  // limit before the cycle after a frame's last beat starts in that cycle, and a fire
  // that finds a frame on the wire starts within 3 cycles of its last beat
  localparam int TickToWire = 12;
  localparam int PortGap = 3;
  // Segments the peer holds when the ticks come, of the message's 8
  localparam int Rounds[4] = '{1, 4, 5, 6};

  function new(mz_tb_env env);
    super.new(env, "held_pool_neighbour");
    watchdog_cycles = 400000;
  endfunction

  function bit of_session(mz_frame frame, int sid);
    mz_segment segment = mz_parse_frame(frame.data);
    return segment.tuple_valid && segment.src_port == env.model.sessions[sid].src_port;
  endfunction

  // One message on A, and ticks on A and then B once the peer holds some of its segments
  task round(int segments, int offset);
    mz_tick hit_b = make_tick(InstrB, 64'd1);
    logic [15:0] tag;
    int segments_before;
    int due = -1;
    int start_b = -1;
    int full = 0;
    int fired = 0;
    int full_before = 0;
    int fired_before = 0;
    string label = $sformatf("ticks after %0d segments", segments);

    for (int i = 0; i < TriggersA; i++) begin
      full_before += refusals_of(1400 + i, mz_pkg::RSN_QUEUE_FULL);
      fired_before += fires_of(1400 + i);
    end

    // The MAC takes about 3 beats in 10
    env.mac_tx.pace_enable   = 1'b0;
    env.mac_tx.stall_percent = 70;

    progress($sformatf("%s: message of %0d bytes on session %0d", label, MessageLen, SidA));
    write_buffer(offset, pattern(MessageLen, offset / 256));
    segments_before = env.peer.by_sid(SidA).whole_segments;
    host_send(SidA, offset, MessageLen, 1'b0, tag);
    for (
        int i = 0;
        i < 6000 && env.peer.by_sid(SidA).whole_segments < segments_before + segments;
        i++
    )
      env.wait_cycles(1);

    // Fires behind the message take the session's 4 places, and the rest find them full
    progress($sformatf("%s: two ticks on session %0d, then one on session %0d", label, SidA, SidB));
    env.model.fire_queue_room[SidA] = HeldPlaces;
    send_tick(make_tick(InstrA, 64'd1));
    send_tick(make_tick(InstrA, 64'd1));
    send_tick(hit_b);
    while (hit_b.last_beat_cycle < 0) env.wait_cycles(1);
    env.wait_cycles(1500);

    // The first frame that ends late enough for B's fire, and B's first frame
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.last_beat_cycle < hit_b.last_beat_cycle) continue;
      if (due < 0 && frame.last_beat_cycle + 1 - hit_b.last_beat_cycle >= TickToWire)
        due = int'(frame.last_beat_cycle + 1);
      if (start_b < 0 && frame.first_valid_cycle >= hit_b.last_beat_cycle && of_session(
              frame, SidB
          ))
        start_b = int'(frame.first_valid_cycle);
    end
    progress($sformatf(
             "%s: session %0d fired %0d cycles after its tick, due at %0d",
             label,
             SidB,
             start_b - hit_b.last_beat_cycle,
             due - hit_b.last_beat_cycle
             ));
    check(start_b >= 0, $sformatf("%s: session %0d sent its fire", label, SidB));
    check(due >= 0 && start_b >= 0 && start_b <= due + PortGap - 1, $sformatf(
          "%s: session %0d started %0d cycles after the frame ahead ended, limit %0d",
          label,
          SidB,
          start_b - due + 1,
          PortGap
          ));

    env.mac_tx.stall_percent = 0;
    env.mac_tx.pace_enable   = 1'b1;
    expect_ok(tag, $sformatf("%s: HOST_SEND", label));
    drain(20000);
    env.model.fire_queue_room[SidA] = -1;

    for (int i = 0; i < TriggersA; i++) begin
      full += refusals_of(1400 + i, mz_pkg::RSN_QUEUE_FULL);
      fired += fires_of(1400 + i);
    end
    full -= full_before;
    fired -= fired_before;
    progress($sformatf(
             "%s: session %0d: %0d fires, %0d refused QUEUE_FULL", label, SidA, fired, full));
    check(fired == HeldPlaces && full == 2 * TriggersA - HeldPlaces, $sformatf(
          "%s: session %0d: %0d fires and %0d QUEUE_FULL, expected %0d and %0d",
          label,
          SidA,
          fired,
          full,
          HeldPlaces,
          2 * TriggersA - HeldPlaces
          ));
  endtask

  task body();
    mz_session_cfg a = new(SidA);
    mz_session_cfg b = new(SidB);
    mz_bytes_t body;
    mz_patch_cfg none[$];
    logic [15:0] tag;

    a.mss = 128;
    b.mss = 128;
    log_plain(a);
    open_session(a);
    log_plain(b);
    open_session(b);
    // 30-byte templates without fields
    for (int i = 0; i < 30; i++) body.push_back(8'h30 + 8'(i));
    for (int i = 0; i <= TriggersA; i++) begin
      template_load(170 + i, (i < TriggersA) ? SidA : SidB, body, none, 256 * i, tag);
      expect_ok(tag, $sformatf("TMPL_LOAD of template %0d", 170 + i));
    end
    for (int i = 0; i < TriggersA; i++)
      arm_ok(1400 + i, 170 + i, InstrA, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1410, 175, InstrB, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    foreach (Rounds[i]) round(Rounds[i], 16384 + 2048 * i);
    check_capture();
  endtask
endclass
