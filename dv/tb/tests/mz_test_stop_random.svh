// Random host sends and fires with RSTs and DDR write errors

class mz_test_stop_random extends mz_tcp_test;
  localparam logic [31:0] InstrBase = 32'h0000_8900;
  // Register reset values (the guide, Registers)
  localparam int FireWaitLimit = 2000;
  localparam int TickToWire = 12;
  localparam int DupAckBound = 200;
  localparam int LongestFrameBeats = (1460 + 54 + 12 + 4 + 7) / 8;
  localparam int LongestFireBeats = (278 + 54 + 12 + 4 + 7) / 8;
  // The guide gives no figure for an event after its frame's last beat; the test allows the
  // 64 cycles its handback bound gives the path from the frame builder to the event stream
  localparam int EventAllowance = 64;
  // Longest wait of a hit for its outcome, as in the test of a fire beside a drop
  localparam int HitBound = 4 + FireWaitLimit + LongestFrameBeats + 3 + LongestFireBeats +
      EventAllowance;
  // The peer's ACK frame: 54 header bytes, 12 timestamp bytes and 4 of 802.1Q
  localparam int AckBeats = (54 + 12 + 4 + 7) / 8;

  typedef enum {
    ROLE_IDLE,
    ROLE_SEND,
    ROLE_RST,
    ROLE_DDR_FIRE
  } role_e;

  mz_prng prng;
  int sessions;
  int epochs;
  int epochs_run;
  int max_length;
  int max_mss;
  int min_mss;
  mz_session_cfg configs[int];
  longint installed_at[int];
  bit stopped[int];
  int next_port;
  int install_count;
  semaphore command_lock;
  // The feed drives one tick at a time
  semaphore tick_lock;
  // Books of one epoch
  role_e roles[int];
  int ticks_of[int];
  logic [15:0] send_tags[$];
  int send_lengths[$];
  int send_sids[$];
  longint last_stimulus;
  int stops;
  int rsts;
  int ddr_errors;
  int hits;
  int sends;

  function new(mz_tb_env env);
    int seed;
    super.new(env, "stop_random");
    watchdog_cycles = 3000000;
    command_lock = new(1);
    tick_lock = new(1);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    prng = new(longint'(seed) ^ 64'h5354_4f50);
  endfunction

  function logic [31:0] instrument(int sid);
    return InstrBase + 32'(sid);
  endfunction

  function int send_offset(int sid);
    return (mz_pkg::CfgHostBufBytes >= 4096) ? 8192 + 4096 * sid : 256 + 192 * sid;
  endfunction

  function int outcomes_of(int trg);
    return fires_of(trg) + refusals_of(trg);
  endfunction

  // Install a session in a random mode with a 1- to 40-byte template on one trigger
  task open_random(int sid);
    mz_session_cfg cfg = new(sid);
    mz_patch_cfg none[$];
    mz_bytes_t body;
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
    int mode_choice = int'(prng.range(2));
    int length = int'(prng.range(40, 1));
    cfg.mss = int'(prng.range(max_mss, min_mss));
    cfg.snd_nxt = prng.word();
    cfg.rcv_nxt = prng.word();
    cfg.ip_id = 16'(prng.word());
    cfg.rec_seq = 0;
    cfg.local_port = 16'(next_port);
    next_port++;
    cfg.sid = sid + mz_pkg::CfgSessions * install_count;
    install_count++;
    if (mode_choice == 0) begin
      cfg.mode = mz_pkg::MODE_TCP;
      log_plain(cfg);
    end else tls_session(cfg, (sid & ~1) | ((mode_choice == 2) ? 1 : 0));
    cfg.sid = sid;

    // A handed-back session's trigger may still be armed
    if (configs.exists(sid)) begin
      disarm(sid, tag);
      done_status(tag, status, detail);
    end
    open_session(cfg);
    configs[sid] = cfg;
    installed_at[sid] = mz_now();
    stopped[sid] = 1'b0;
    env.peer.suspend_acks(sid, 1'b0);
    for (int i = 0; i < length; i++) body.push_back(8'(prng.word()));
    template_load(sid, sid, body, none, 64 * sid, tag);
    expect_ok(tag, $sformatf("TMPL_LOAD on session %0d", sid));
    arm_ok(sid, sid, instrument(sid), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    progress($sformatf(
             "session %0d installed %s, mss %0d, template of %0d bytes",
             sid,
             cfg.mode.name(),
             cfg.mss,
             length
             ));
  endtask

  // IP IDs of a session's frames since its install advance by one a frame
  function void check_ip_ids(int sid, string what);
    logic [15:0] expected = configs[sid].ip_id;
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.aborted || frame.first_valid_cycle <= installed_at[sid]) continue;
      segment = mz_parse_frame(frame.data);
      if (!of_session(segment, sid)) continue;
      check(segment.ip_id == expected, $sformatf(
            "%s: frame %0d of session %0d at cycle %0d has IP ID 0x%04x, expected 0x%04x",
            what,
            frame.index,
            sid,
            frame.first_valid_cycle,
            segment.ip_id,
            expected
            ));
      expected = segment.ip_id + 16'd1;
    end
  endfunction

  // A host send of a session, serialized against the other commands of the epoch
  task post_send(int sid, int length, output logic [15:0] tag);
    command_lock.get();
    send_message(sid, send_offset(sid), length, int'(prng.range(200)), tag);
    command_lock.put();
    send_tags.push_back(tag);
    send_lengths.push_back(length);
    send_sids.push_back(sid);
    if (mz_now() > last_stimulus) last_stimulus = mz_now();
  endtask

  task tick_session(int sid);
    mz_tick hit = make_tick(instrument(sid), 64'(hits));
    tick_lock.get();
    send_tick(hit);
    tick_lock.put();
    ticks_of[sid]   = ticks_of.exists(sid) ? ticks_of[sid] + 1 : 1;
    hits_total[sid] = hits_total.exists(sid) ? hits_total[sid] + 1 : 1;
    hits++;
    if (mz_now() > last_stimulus) last_stimulus = mz_now();
  endtask

  // Watch the DDR for the error response of a session's ring and stop the session in the model
  task watch_ddr(int sid);
    int errors_before = env.ddr.errors_sent;
    for (int i = 0; i < 20000 && env.ddr.errors_sent == errors_before; i++) env.wait_cycles(1);
    env.ddr.error_range_on = 1'b0;
    check(env.ddr.errors_sent != errors_before, $sformatf("DDR error given on session %0d", sid));
    if (env.ddr.errors_sent == errors_before) return;
    env.model.hand_back(sid, 5, mz_now());
    env.scoreboard.flush();
  endtask

  // Cycles within which an epoch's commands, hits and handbacks resolve. Every message
  // starts 11 cycles after its command on an idle engine and is confirmed 4 cycles later
  // (the guide, Host sends and raw frames). Each segment then takes its frame, the peer's
  // ACK frame, the 8 cycles until an ACK is seen, its sealing at a block a cycle with 16
  // cycles of staging, and the 12 cycles of tick to wire as the start of the next frame.
  // Every fire adds its frame and the 3 cycles of a fire behind a frame, every stop the
  // handback bound of ceil(mss / 8) + 64 cycles behind the longest frame, and the last hit
  // the hit bound.
  function longint epoch_bound();
    longint bound = HitBound;
    foreach (send_tags[i]) begin
      int mss = configs[send_sids[i]].mss;
      int bytes = send_lengths[i] + ((configs[send_sids[i]].mode == mz_pkg::MODE_TCP) ? 0 : 22);
      int segments = (bytes + mss - 1) / mss;
      bound += 15 + segments * ((mss + 54 + 12 + 4 + 7) / 8 + AckBeats + 8 + (mss + 15) / 16 + 16 +
                                TickToWire);
    end
    foreach (roles[sid])
    if (roles[sid] != ROLE_IDLE && roles[sid] != ROLE_SEND)
      bound += (configs[sid].mss + 7) / 8 + 64 + LongestFrameBeats;
    bound += hits * (LongestFireBeats + 3);
    return bound;
  endfunction

  // One epoch of sends, ticks and stops

  // One session's send, tick or RST in an epoch
  task automatic session_thread(int session, int start, int length, int rst_delay, int tick_delay,
                                int companion);
    logic [15:0] tag;
    env.wait_cycles(start);
    case (roles[session])
      ROLE_SEND, ROLE_RST: post_send(session, length, tag);
      ROLE_DDR_FIRE: tick_session(session);
      default: ;
    endcase
    if (roles[session] == ROLE_RST) begin
      env.wait_cycles(rst_delay);
      // A tick of another session follows the RST closely, so that its fire meets the drop
      // of the stopped session's segments
      if (companion >= 0)
        fork
          begin
            env.wait_cycles(tick_delay);
            tick_session(companion);
          end
        join_none
      env.peer.suspend_acks(session, 1'b1);
      env.peer.send_rst(session);
      if (mz_now() > last_stimulus) last_stimulus = mz_now();
    end
  endtask

  task epoch(int number);
    int ddr_sid = -1;
    int stop_count = 0;
    longint bound;
    longint deadline;
    bit resolved;
    string what = $sformatf("epoch %0d", number);
    send_tags.delete();
    send_lengths.delete();
    send_sids.delete();
    roles.delete();
    ticks_of.delete();
    hits = 0;
    last_stimulus = mz_now();

    // Reinstall the sessions stopped in the last epoch
    for (int sid = 0; sid < sessions; sid++)
      if (!configs.exists(sid) || stopped[sid]) open_random(sid);
    settle();

    // Roles: about half the sessions send, some of them are stopped by a RST, and in about one
    // epoch in three an idle session takes a DDR write error on the ring write of a fire
    for (int sid = 0; sid < sessions; sid++) begin
      roles[sid] = ROLE_IDLE;
      if (prng.range(99) < 60) roles[sid] = ROLE_SEND;
      if (roles[sid] == ROLE_SEND && prng.range(99) < 40 && stop_count < sessions - 1) begin
        roles[sid] = ROLE_RST;
        stop_count++;
      end
    end
    if (prng.range(2) == 0) begin
      ddr_sid = int'(prng.range(sessions - 1));
      if (roles[ddr_sid] == ROLE_IDLE || roles[ddr_sid] == ROLE_SEND) begin
        roles[ddr_sid] = ROLE_DDR_FIRE;
        // The HANDBACK reports snd_una at the stop, so the peer holds its ACKs
        env.peer.suspend_acks(ddr_sid, 1'b1);
        env.ddr.error_addr_lo  = configs[ddr_sid].ring_base;
        env.ddr.error_addr_hi  = configs[ddr_sid].ring_base + (40'd1 << configs[ddr_sid].ring_log2);
        env.ddr.error_range_on = 1'b1;
      end else ddr_sid = -1;
    end
    foreach (roles[sid]) begin
      if (roles[sid] == ROLE_RST) rsts++;
      if (roles[sid] == ROLE_DDR_FIRE) ddr_errors++;
      if (roles[sid] != ROLE_IDLE && roles[sid] != ROLE_SEND) stopped[sid] = 1'b1;
    end

    // Sends, RSTs, the DDR error and ticks at random times. Ticks go only to sessions that
    // are not stopped in the epoch, so every hit has one outcome that the model predicts.
    fork
      begin
        if (ddr_sid >= 0)
          fork
            watch_ddr(ddr_sid);
          join_none
        for (int sid = 0; sid < sessions; sid++) begin
          automatic int session = sid;
          automatic int start = int'(prng.range(300));
          automatic int length = int'(prng.range(max_length, 1));
          automatic int rst_delay = int'(prng.range(160));
          automatic int tick_delay = int'(prng.range(100));
          automatic int companion = int'(prng.range(sessions - 1));
          if (roles[companion] != ROLE_IDLE && roles[companion] != ROLE_SEND) companion = -1;
          // Run each session's thread in a task of its own, so that every thread keeps its
          // own values also where it forks again
          fork
            session_thread(session, start, length, rst_delay, tick_delay, companion);
          join_none
        end
        begin
          int count = int'(prng.range(8, 2));
          for (int i = 0; i < count; i++) begin
            int sid = int'(prng.range(sessions - 1));
            env.wait_cycles(int'(prng.range(120, 2)));
            if (roles[sid] == ROLE_IDLE || roles[sid] == ROLE_SEND) tick_session(sid);
          end
        end
        wait fork;
      end
    join

    // Every command, hit and stop resolves within the epoch's bound
    bound = epoch_bound();
    deadline = last_stimulus + bound;
    resolved = 1'b0;
    while (!resolved && mz_now() <= deadline) begin
      resolved = 1'b1;
      foreach (send_tags[i]) if (done_of(send_tags[i]) == null) resolved = 1'b0;
      foreach (ticks_of[sid]) if (outcomes_of(sid) < expected_outcomes(sid)) resolved = 1'b0;
      foreach (roles[sid])
      if (roles[sid] != ROLE_IDLE && roles[sid] != ROLE_SEND && handback_since(sid) == null)
        resolved = 1'b0;
      if (!resolved) env.wait_cycles(1);
    end
    foreach (send_tags[i])
      check(done_of(send_tags[i]) != null, $sformatf(
            "%s: HOST_SEND of %0d bytes on session %0d completed within %0d cycles of the last stimulus",
            what,
            send_lengths[i],
            send_sids[i],
            bound
            ));
    foreach (ticks_of[sid])
      check(outcomes_of(sid) >= expected_outcomes(sid), $sformatf(
            "%s: every hit of trigger %0d resolved within %0d cycles of the last stimulus, %0d of %0d",
            what,
            sid,
            bound,
            outcomes_of(
                sid
            ),
            expected_outcomes(
                sid
            )
            ));
    foreach (roles[sid])
      if (roles[sid] != ROLE_IDLE && roles[sid] != ROLE_SEND)
        check(handback_since(sid) != null, $sformatf(
              "%s: HANDBACK of session %0d within %0d cycles of the last stimulus", what, sid, bound
              ));
    env.ddr.error_range_on = 1'b0;
    settle();
    for (int sid = 0; sid < sessions; sid++) check_ip_ids(sid, what);
    progress($sformatf(
             "%s: %0d sends, %0d hits, %0d stopped, resolved %0d cycles after the last stimulus, bound %0d",
             what,
             send_tags.size(),
             hits,
             stop_count + ((ddr_sid >= 0) ? 1 : 0),
             mz_now() - last_stimulus,
             bound
             ));
    sends += send_tags.size();
  endtask

  // Hits of a trigger so far, each of which ends in one FIRED or REFUSED event
  int hits_total[int];

  function int expected_outcomes(int sid);
    return hits_total.exists(sid) ? hits_total[sid] : 0;
  endfunction

  function mz_event handback_since(int sid);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_HANDBACK && int'(item.beats[0][21:16]) == sid &&
          item.cycle > installed_at[sid])
        return item;
    end
    return null;
  endfunction

  task settle();
    int quiet = 0;
    for (int i = 0; i < 20000 && quiet < 200; i++) begin
      env.wait_cycles(1);
      if (env.mac_tx.vif.tvalid || env.host.evt.tvalid || env.mac_rx.backlog() > 0) quiet = 0;
      else quiet++;
    end
  endtask

  // One tick per session and a duplicate ACK on a quiet engine
  task quiet_checks();
    mz_peer_session peer;
    longint ooo_end;
    longint latency;
    int index;
    for (int sid = 0; sid < sessions; sid++) if (stopped[sid]) open_random(sid);
    settle();
    for (int sid = 0; sid < sessions; sid++) begin
      mz_tick hit = make_tick(instrument(sid), 64'(sid));
      int outcomes_before = outcomes_of(sid);
      send_tick(hit);
      for (int i = 0; i < HitBound && outcomes_of(sid) == outcomes_before; i++) env.wait_cycles(1);
      check(outcomes_of(sid) > outcomes_before, $sformatf(
            "quiet engine: hit of session %0d resolved within %0d cycles", sid, HitBound));
      latency = latency_since(hit, sid);
      check(latency >= 0 && latency <= TickToWire, $sformatf(
            "quiet engine: tick to wire %0d cycles on session %0d, limit %0d",
            latency,
            sid,
            TickToWire
            ));
      progress($sformatf("quiet engine: tick to wire %0d cycles on session %0d", latency, sid));
      settle();
    end
    peer  = env.peer.by_sid(0);
    index = env.mac_rx.queued;
    peer_segment(0, TcpFlagAck | TcpFlagPsh, peer.snd_nxt + 32'd100, pattern(20, 1));
    ooo_end = -1;
    for (int i = 0; i < 2000 && ooo_end < 0; i++) begin
      env.wait_cycles(1);
      ooo_end = rx_end_cycle(index);
    end
    env.wait_cycles(DupAckBound + 50);
    latency = -1;
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment = mz_parse_frame(frame.data);
      if (latency < 0 && ooo_end >= 0 && frame.first_valid_cycle > ooo_end && !frame.aborted &&
          of_session(
              segment, 0
          ) && segment.payload.size() == 0)
        latency = frame.first_valid_cycle - ooo_end;
    end
    check(latency >= 0 && latency <= DupAckBound, $sformatf(
          "quiet engine: duplicate ACK %0d cycles after the out-of-order segment, limit %0d",
          latency,
          DupAckBound
          ));
    for (int sid = 0; sid < sessions; sid++) check_ip_ids(sid, "quiet engine");
  endtask

  task body();
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = (mz_pkg::CfgHostBufBytes >= 4096) ? 12 : 24;
    sessions = (mz_pkg::CfgSessions >= 6) ? 6 : mz_pkg::CfgSessions;
    if (mz_pkg::CfgHostBufBytes >= 4096) begin
      max_length = 3000;
      min_mss = 300;
      max_mss = 1000;
    end else begin
      max_length = 192;
      min_mss = 60;
      max_mss = 150;
    end
    next_port = 44000;
    install_count = 0;
    env.mac_tx.pace_enable = 1'b0;
    // ACKs meet fires at random, so each fire may end in any outcome the guide allows
    env.model.open_outcomes = 1'b1;
    // Stop after the first failed epoch, whose hang leaves the later epochs without meaning
    for (int number = 0; number < epochs && failures == 0; number++) begin
      epoch(number);
      epochs_run++;
    end
    if (failures == 0) quiet_checks();
    else progress("traffic stopped after a failed epoch");
    progress($sformatf(
             "%0d of %0d epochs: %0d sends, %0d RSTs, %0d DDR errors",
             epochs_run,
             epochs,
             sends,
             rsts,
             ddr_errors
             ));
    check_capture();
  endtask
endclass
