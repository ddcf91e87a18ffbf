// Random traffic on fixed seeds

// One step of the random traffic
class mz_random_step;
  typedef enum {
    STEP_TICKS,
    STEP_HOST_SEND,
    STEP_RAW_SEND,
    STEP_ARM,
    STEP_DISARM,
    STEP_MODIFY,
    STEP_TMPL_LOAD,
    STEP_KILL,
    STEP_REINSTALL,
    STEP_WAIT,
    STEP_REFUSE,
    STEP_WINDOW,
    STEP_KILL_RACE
  } kind_e;

  kind_e       kind;
  int unsigned session;
  int unsigned length;
  int unsigned count;
  int unsigned choice;
  int unsigned pause;
  // Weights of the step kinds, set by the test's mode
  int          weight     [kind_e];
  int          sessions;
  int          max_length;
  mz_bytes_t   data;

  function new();
    weight[STEP_TICKS] = 30;
    weight[STEP_HOST_SEND] = 30;
    weight[STEP_RAW_SEND] = 5;
    weight[STEP_ARM] = 5;
    weight[STEP_DISARM] = 0;
    weight[STEP_MODIFY] = 0;
    weight[STEP_TMPL_LOAD] = 0;
    weight[STEP_KILL] = 0;
    weight[STEP_REINSTALL] = 0;
    weight[STEP_WAIT] = 10;
    weight[STEP_REFUSE] = 0;
    weight[STEP_WINDOW] = 0;
    weight[STEP_KILL_RACE] = 0;
    sessions = 1;
    max_length = 1;
  endfunction

  // Draw the kind by weight, then the fields, then the payload
  function void draw(mz_prng prng);
    int total = 0;
    int pick;
    foreach (weight[kind_index]) total += weight[kind_index];
    pick = int'(prng.range(total - 1));
    foreach (weight[kind_index]) begin
      if (pick >= 0 && pick < weight[kind_index]) kind = kind_index;
      pick -= weight[kind_index];
    end
    session = prng.range(sessions - 1);
    length  = prng.range(max_length, 1);
    count   = prng.range(6, 1);
    choice  = prng.range(999);
    pause   = prng.range(600);
    data.delete();
    for (int i = 0; i < length; i++) data.push_back(8'(prng.word()));
  endfunction
endclass

class mz_test_random extends mz_tls_send_test;
  localparam int MaxInstruments = 128;
  localparam int MessageBase = 16384;
  localparam int TemplateSlot = 256;
  localparam int TriggersPerSession = 48;
  // Queued fires the engine holds in all, and per session (the guide, Limits)
  localparam int FiresInAll = 8;
  localparam int FiresPerSession = 4;
  // Refusal sessions and the check their role fails first with acknowledgments held:
  // cwnd of 10 segments of 100 to 160 bytes, a 4 KiB ring, or the 29 descriptors a session
  // may hold for one more frame. A body of at least 160 bytes reaches the cwnd and ring
  // limits before the 30th segment (4,096 / 160 is below 26), and 30 bodies of at most 278
  // bytes fit cwnd 10 x 1,460.
  localparam int RoleCwnd = 0;
  localparam int RoleRing = 1;
  localparam int RoleDesc = 2;
  localparam int RoleRate = 3;
  localparam int RefusalBodyMin = 160;
  localparam int RefusalTrigger = TriggersPerSession - 1;
  // Fires of one run with acknowledgments held, more than the 31 the descriptors take
  localparam int RunFires = 36;
  // Reasons the test must reach on every seed
  localparam int Reasons = 9;

  mz_prng prng;
  // REFUSED events by reason and refusal steps by action
  int refusal_steps[4];
  // REFUSED events by reason before the refusal steps, window changes and kill races
  int traffic_reasons[Reasons];
  int window_changes;
  int kill_races;
  bit never_quiet[int];
  // Data segments the peer had received on a session when it was last installed
  int data_at_install[int];
  int late_aborts;
  string mode;
  int sessions;
  int steps;
  mz_session_cfg configs[int];
  logic [31:0] instruments[MaxInstruments];
  // Instruments in use, two for every session
  int instrument_count;
  // Host sends in flight: tag, buffer range and session
  int send_tags[$];
  int send_offsets[$];
  int send_lengths[$];
  int send_sessions[$];
  int raw_tags[$];
  int next_offset;
  int next_port;
  int reinstalls;
  int installs[int];
  int handbacks[3];
  int arms;
  int disarms;
  int modifies;
  int template_loads;
  int kills;
  bit kill_all_on;
  logic [63:0] kill_mask;
  int fill_ids[$];
  int network_changes;
  // Triggers the test armed, by session
  int armed[int][$];
  // Outcomes the test waits for: FIRED and REFUSED events expected so far
  int outcomes_expected;
  // Serializes ticks against table commands and register writes
  semaphore table_lock;
  bit traffic_done;
  int host_sends;
  int raw_sends;
  int ticks_sent;
  int hits_sent;

  function new(mz_tb_env env);
    int seed;
    super.new(env, "random");
    watchdog_cycles = 3000000;
    table_lock = new(1);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    prng = new(longint'(seed));
  endfunction

  // Completion of a command that may wait behind long host sends
  task late_done_status(logic [15:0] tag, output logic [7:0] status, output logic [63:0] detail);
    mz_event done;
    wait_done(tag, done, 200000);
    status = 8'hff;
    detail = '0;
    if (done != null) begin
      status = done.beats[0][47:40];
      detail = done.beats[0][127:64];
    end
  endtask

  // A closed peer window holds a queued message, and every table command behind it
  function bit window_closed();
    foreach (env.peer.sessions[i]) if (env.peer.sessions[i].window_bytes == 0) return 1'b1;
    return 1'b0;
  endfunction

  function int outcomes_seen();
    return count_events(mz_pkg::EVT_FIRED) + count_events(mz_pkg::EVT_REFUSED);
  endfunction

  function bit done_seen(int tag);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_DONE && int'(item.beats[0][31:16]) == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drop completed sends from the books
  function void retire_sends();
    int index = 0;
    while (index < send_tags.size()) begin
      if (done_seen(send_tags[index])) begin
        send_tags.delete(index);
        send_offsets.delete(index);
        send_lengths.delete(index);
        send_sessions.delete(index);
      end else index++;
    end
    index = 0;
    while (index < raw_tags.size()) begin
      if (done_seen(raw_tags[index])) raw_tags.delete(index);
      else index++;
    end
  endfunction

  function int sends_of(int sid);
    int count = 0;
    foreach (send_sessions[i]) if (send_sessions[i] == sid) count++;
    return count;
  endfunction

  // A buffer range that no send in flight uses, or -1
  function int buffer_range(int len);
    int size = (len + 15) / 16 * 16;
    int offset = next_offset;
    if (offset + size > mz_pkg::CfgHostBufBytes) offset = MessageBase;
    foreach (send_offsets[i]) begin
      if (offset < send_offsets[i] + send_lengths[i] && send_offsets[i] < offset + size) return -1;
    end
    next_offset = offset + size;
    return offset;
  endfunction

  // Every third session tests the head checks, with a trigger, template and instrument
  // of its own that the other steps leave alone
  function bit refusal_session(int sid);
    // Under network faults session 7 carries host sends alone, so session 9 takes its place
    if (mode == "net" && sid == 9) return 1'b1;
    return sid % 3 == 1 && !host_only(sid);
  endfunction

  // Roles go round the refusal sessions in order, so every seed has each of the four roles
  function int role_of(int sid);
    int index = 0;
    for (int other = 0; other < sid; other++) if (refusal_session(other)) index++;
    return index % 4;
  endfunction

  function logic [31:0] refusal_instrument(int sid);
    return 32'h00e0_0000 + 32'(sid);
  endfunction

  task refusal_trigger(int sid, output logic [7:0] status);
    logic [15:0] tag;
    logic [63:0] detail;
    arm(sid * TriggersPerSession + RefusalTrigger, 2 * sid, refusal_instrument(sid), 1'b1,
        mz_pkg::COND_ANY, 64'sd0, 255, mz_pkg::SPEC_HEADER, tag);
    late_done_status(tag, status, detail);
  endtask

  // Under network faults every fourth session carries host sends alone, with a floor of two
  // segments, so that NewReno decides when its messages start
  function bit host_only(int sid);
    return mode == "net" && sid % 4 == 3;
  endfunction

  // Session settings of one install
  function mz_session_cfg session_config(int sid, int mode_choice);
    mz_session_cfg cfg = new(sid);
    cfg.mss = (mode == "net") ? prng.range(1460, 400) : prng.range(1460, 536);
    cfg.ts_on = prng.range(1);
    cfg.vlan_on = (prng.range(3) == 0);
    cfg.peer_wscale = 7;
    cfg.peer_wnd = 16'hffff;
    cfg.own_wscale = 7;
    cfg.rcv_wnd = 16'd1024;
    // A floor as a host sets it, a few segments
    cfg.cwnd_floor = host_only(sid) ? 2 : prng.range(10, 2);
    cfg.local_port = 16'(next_port);
    next_port++;
    cfg.snd_nxt = prng.word();
    cfg.rcv_nxt = prng.word();
    cfg.ip_id = 16'(prng.word());
    cfg.ts_offset = prng.word();
    cfg.ring_log2 = 20;
    cfg.ring_base = 40'h00_0010_0000 * 40'(sid + 1);
    // A rate bucket on one session in four, refilled many times in a run
    if (!host_only(sid) && prng.range(3) == 0) begin
      cfg.rate_burst  = prng.range(8, 3);
      cfg.rate_period = prng.range(12, 4);
    end
    if (refusal_session(sid)) begin
      // A host's own settings: a floor of two segments and an unscaled window
      cfg.cwnd_floor = 2;
      cfg.peer_wscale = 0;
      cfg.peer_wnd = 16'hffff;
      cfg.rate_burst = 0;
      cfg.rate_period = 0;
      cfg.ring_log2 = 20;
      case (role_of(
          sid
      ))
        RoleCwnd: cfg.mss = prng.range(160, 100);
        RoleRing: begin
          cfg.mss = 1460;
          cfg.ring_log2 = 12;
        end
        RoleDesc: cfg.mss = 1460;
        default: begin
          cfg.mss = prng.range(1460, 536);
          cfg.rate_burst = prng.range(3, 1);
          cfg.rate_period = prng.range(300, 100);
        end
      endcase
    end
    // The tshark check builds a prologue record for every record number before the first
    cfg.rec_seq = (mode_choice == 0) ? 0 : longint'(prng.range(250));
    return cfg;
  endfunction

  // Install a session in plain TCP (0), AES-128 (1) or AES-256 (2). Generated session keys
  // alternate between the suites, and each install goes in the key log under its own
  // number so that the capture checks tell installs of one session apart.
  task open_random(int sid, int mode_choice, output logic [7:0] status);
    mz_session_cfg cfg = session_config(sid, mode_choice);
    int index = (sid & ~1) | ((mode_choice == 2) ? 1 : 0);
    logic [15:0] tag;
    logic [63:0] detail;
    if (!installs.exists(sid)) installs[sid] = 0;
    cfg.sid = sid + mz_pkg::CfgSessions * installs[sid];
    if (mode_choice == 0) log_plain(cfg);
    else tls_session(cfg, index);
    cfg.sid = sid;
    installs[sid]++;
    configs[sid] = cfg;
    install(cfg, tag);
    late_done_status(tag, status, detail);
    data_at_install[sid] = env.peer.by_sid(sid).data_segments;
    // The rate bucket's period counts from the install, which the DONE follows closely
    if (cfg.rate_burst != 0) begin
      foreach (env.host.event_log[i]) begin
        mz_event item = env.host.event_log[i];
        if (item.etype == mz_pkg::EVT_DONE && item.beats[0][31:16] == tag)
          env.model.sessions[sid].rate_cycle = item.cycle;
      end
    end
  endtask

  // Template with random length and fields, placed in the session's slot
  task load_random(int tmpl, int sid, output logic [7:0] status, input int shortest = 16);
    int len = prng.range(256, shortest);
    mz_patch_cfg patches[$];
    logic [15:0] tag;
    logic [63:0] detail;
    mz_bytes_t body;
    for (int i = 0; i < len; i++) body.push_back(8'h20 + 8'(prng.range(94)));
    if (len >= 64 && prng.range(1)) order_patches(len, patches);
    else begin
      patches.push_back(mz_patch(0, 4, mz_pkg::PATCH_BIN_CTR, prng.range(1)));
      if (len >= 12) patches.push_back(mz_patch(4, 8, mz_pkg::PATCH_TICK_BIN, prng.range(5)));
    end
    template_load(tmpl, sid, body, patches, TemplateSlot * (tmpl % 64), tag);
    late_done_status(tag, status, detail);
  endtask

  // Trigger of a session on a random instrument, under the table lock
  task arm_random(int sid, int trg, output logic [7:0] status);
    logic [15:0] tag;
    logic [63:0] detail;
    int tmpl = 2 * sid + prng.range(1);
    int instr = prng.range(instrument_count - 1);
    mz_pkg::cond_e cond = mz_pkg::cond_e'(prng.range(5));
    int fires = prng.range(30, 1);
    mz_pkg::spec_e spec = mz_pkg::spec_e'(prng.range(1));
    arm(trg, tmpl, instruments[instr], 1'b1, cond, 64'sd0, fires, spec, tag);
    late_done_status(tag, status, detail);
  endtask

  // Hits a tick on an instrument would make now, by session
  function void hits_of(logic [31:0] instr, longint price, ref int per_session[int], ref int total);
    foreach (env.model.triggers[i]) begin
      mz_model_trigger trigger = env.model.triggers[i];
      if (trigger.armed && trigger.fires > 0 && trigger.instr == instr && trigger.side &&
          env.model.condition_met(
              trigger, price
          )) begin
        total++;
        if (per_session.exists(trigger.sid)) per_session[trigger.sid]++;
        else per_session[trigger.sid] = 1;
      end
    end
  endfunction

  // A burst of ticks back to back at the feed rate, each on its own instrument. The burst
  // makes at most as many hits as the engine queues, so no fire is refused for room.
  task tick_burst(int count, int first = -1);
    table_lock.get();
    tick_burst_held(count, first);
    table_lock.put();
  endtask

  // The same with the table lock already taken
  task tick_burst_held(int count, int first = -1);
    int per_session[int];
    int total = 0;
    int used[int];
    mz_tick burst[$];
    for (int i = 0; i < count; i++) begin
      int instr = (i == 0 && first >= 0) ? first : prng.range(instrument_count - 1);
      longint price = longint'(prng.range(200)) - 100;
      int trial_session[int] = per_session;
      int trial_total = total;
      bit fits = 1'b1;
      if (used.exists(instr)) continue;
      hits_of(instruments[instr], price, trial_session, trial_total);
      if (trial_total > FiresInAll) fits = 1'b0;
      foreach (trial_session[sid]) if (trial_session[sid] > FiresPerSession) fits = 1'b0;
      if (!fits) continue;
      used[instr] = 1;
      per_session = trial_session;
      total = trial_total;
      burst.push_back(make_tick(instruments[instr], price, 1'b1, longint'(prng.range(1000))));
    end
    foreach (burst[i]) begin
      burst[i].feed_time = 32'(mz_now());
      env.feed.pending.put(burst[i]);
    end
    ticks_sent += burst.size();
    hits_sent += total;
    outcomes_expected += total;
    for (
        int i = 0;
        i < 30000 && (outcomes_seen() < outcomes_expected || env.feed.pending.num() > 0);
        i++
    )
      env.wait_cycles(1);
    check(outcomes_seen() >= outcomes_expected, $sformatf(
          "%0d fire outcomes after the burst, saw %0d", outcomes_expected, outcomes_seen()));
    outcomes_expected = outcomes_seen();
  endtask

  // A session that fires and keeps its own settings: no refusal role, no host sends alone
  function bit fire_session(int sid);
    return configs.exists(sid) && !refusal_session(sid) && !host_only(sid);
  endfunction

  // The peer opens a fire session's window partly, or wholly again, while ticks arrive. A
  // partial window of one to two segments, rounded up to its scale, never holds a host
  // segment back for good, so no segment is cut by the persist timer.
  task window_step(mz_random_step step);
    int sid = step.session;
    mz_peer_session peer = env.peer.by_sid(sid);
    int bytes;
    if (!fire_session(sid) || peer == null || peer.window_bytes == 0) return;
    if (step.choice % 3 == 0) bytes = 32'hffff << peer.wscale;
    else begin
      bytes = prng.range(2 * configs[sid].mss, configs[sid].mss);
      bytes = ((bytes + (1 << peer.wscale) - 1) >> peer.wscale) << peer.wscale;
    end
    env.peer.set_window(sid, bytes);
    window_changes++;
  endtask

  // A session's kill bit set while a burst of ticks on its triggers arrives, then cleared
  // with ticks held. Sessions with a rate bucket are left out, because the guide does not
  // say whether a hit that meets a kill on its way takes a token.
  task kill_race(mz_random_step step);
    int sid = step.session;
    int delay = prng.range(40);
    int first;
    logic [63:0] mask = kill_mask;
    if (!fire_session(
            sid
        ) || configs[sid].rate_burst != 0 || kill_mask[sid] || kill_all_on || window_closed())
      return;
    first = session_instrument(sid);
    if (first < 0) return;
    mask[sid] = 1'b1;
    table_lock.get();
    fork
      tick_burst_held(step.count, first);
      begin
        env.wait_cycles(delay);
        write_reg((sid < 32) ? 12'h010 : 12'h014, (sid < 32) ? mask[31:0] : mask[63:32]);
      end
    join
    write_reg((sid < 32) ? 12'h010 : 12'h014, (sid < 32) ? kill_mask[31:0] : kill_mask[63:32]);
    // Let the clear reach the engine before the next tick
    env.wait_cycles(16);
    kill_races++;
    table_lock.put();
  endtask

  task host_message(mz_random_step step, bit any_session = 1'b0);
    int sid = step.session;
    int len = step.length;
    int offset;
    logic [15:0] tag;
    if (!configs.exists(sid) || refusal_session(sid) && !any_session) return;
    if (configs[sid].mode != mz_pkg::MODE_TCP && len > 16384) len = 16384;
    retire_sends();
    if (sends_of(sid) >= 3) return;
    offset = buffer_range(len);
    if (offset < 0) return;
    while (step.data.size() > len) void'(step.data.pop_back());
    write_buffer(offset, step.data);
    host_send(sid, offset, len, 1'b0, tag);
    send_tags.push_back(tag);
    send_offsets.push_back(offset);
    send_lengths.push_back(len);
    send_sessions.push_back(sid);
    host_sends++;
    // Most sends meet a tick on one of the session's own triggers straight away
    if (step.choice % 4 != 0) tick_burst(step.count, session_instrument(sid));
  endtask

  // Instrument of an armed trigger of a session, or -1
  function int session_instrument(int sid);
    int found[$];
    for (int i = 0; i < instrument_count; i++) begin
      for (int trg = sid * TriggersPerSession; trg < (sid + 1) * TriggersPerSession; trg++) begin
        if (env.model.triggers[trg].armed && env.model.triggers[trg].instr == instruments[i]) begin
          found.push_back(i);
          break;
        end
      end
    end
    if (found.size() == 0) return -1;
    return found[prng.range(found.size()-1)];
  endfunction

  // ARP-like frame of random length, so that no one takes it for a session segment
  task raw_frame(mz_random_step step);
    int len = 14 + step.length % 1505;
    int offset;
    logic [15:0] tag;
    mz_bytes_t frame = step.data;
    retire_sends();
    if (raw_tags.size() >= 3) return;
    while (frame.size() < len) frame.push_back(8'(prng.word()));
    while (frame.size() > len) void'(frame.pop_back());
    for (int i = 0; i < 6; i++) frame[i] = 8'hff;
    frame[12] = 8'h08;
    frame[13] = 8'h06;
    offset = buffer_range(len);
    if (offset < 0) return;
    write_buffer(offset, frame);
    host_send(0, offset, len, 1'b1, tag);
    raw_tags.push_back(tag);
    send_tags.push_back(tag);
    send_offsets.push_back(offset);
    send_lengths.push_back(len);
    send_sessions.push_back(-1);
    raw_sends++;
  endtask

  // Trigger commands wait for every send ahead of them, and ticks wait for the command
  task table_step(mz_random_step step);
    logic [7:0] status;
    int sid = step.session;
    if (!configs.exists(sid) || window_closed()) return;
    // Refusal sessions keep their own trigger, template and instrument
    if (refusal_session(
            sid
        ) && step.kind != mz_random_step::STEP_KILL && step.kind != mz_random_step::STEP_REINSTALL)
      return;
    if ((step.kind == mz_random_step::STEP_DISARM || step.kind == mz_random_step::STEP_MODIFY) &&
        refusal_session(
            pick_trigger(step.choice, 1'b0) / TriggersPerSession
        ))
      return;
    table_lock.get();
    case (step.kind)
      mz_random_step::STEP_ARM: begin
        int trg = sid * TriggersPerSession + step.choice % TriggersPerSession;
        if (!env.model.triggers[trg].armed && !host_only(sid)) arm_random(sid, trg, status);
        arms++;
      end
      mz_random_step::STEP_DISARM: begin
        logic [15:0] tag;
        logic [63:0] detail;
        int trg = pick_trigger(step.choice);
        disarm(trg, tag);
        late_done_status(tag, status, detail);
        disarms++;
      end
      mz_random_step::STEP_MODIFY: begin
        logic [15:0] tag;
        logic [63:0] detail;
        int trg = pick_trigger(step.choice);
        int tmpl = 2 * sid + prng.range(1);
        int instr = prng.range(instrument_count - 1);
        mz_pkg::cond_e cond = mz_pkg::cond_e'(prng.range(5));
        longint price = longint'(prng.range(100)) - 50;
        int fires = prng.range(30, 1);
        mz_pkg::spec_e spec = mz_pkg::spec_e'(prng.range(1));
        modify(trg, tmpl, instruments[instr], 1'b1, cond, price, fires, spec, tag);
        late_done_status(tag, status, detail);
        modifies++;
      end
      mz_random_step::STEP_TMPL_LOAD: begin
        // Mostly templates that no trigger uses; the model predicts TMPL_IN_USE for the rest
        int tmpl = 2 * sid + step.choice % 2;
        load_random(tmpl, sid, status);
        template_loads++;
      end
      mz_random_step::STEP_KILL: kill_step(step);
      mz_random_step::STEP_REINSTALL: handback_step(step);
      default: ;
    endcase
    table_lock.put();
  endtask

  // A trigger of the test's sessions, armed or not, or a filler trigger
  function int pick_trigger(int choice, bit take = 1'b1);
    if (fill_ids.size() > 0 && choice % 4 == 0) begin
      if (!take) return 0;
      return fill_ids[prng.range(fill_ids.size()-1)];
    end
    if (!take) return (choice / 4 % sessions) * TriggersPerSession;
    return (choice / 4 % sessions) * TriggersPerSession + choice % TriggersPerSession;
  endfunction

  // Set or clear a session's kill bit or the global kill
  task kill_step(mz_random_step step);
    if (step.choice % 3 == 0) begin
      kill_all_on = !kill_all_on;
      write_reg(12'h008, kill_all_on ? 32'h3 : 32'h1);
    end else begin
      kill_mask[step.session] = !kill_mask[step.session];
      write_reg(12'h010, kill_mask[31:0]);
      write_reg(12'h014, kill_mask[63:32]);
    end
    kills++;
    // Let the write reach the engine before the next tick
    env.wait_cycles(8);
  endtask

  // Hand a session back by RST, FIN or SESS_HANDBACK, and install it again in another mode
  task handback_step(mz_random_step step);
    int sid = step.session;
    int kind = step.choice % 3;
    int old_mode = int'(configs[sid].mode);
    int new_mode = (old_mode + 1 + step.choice % 2) % 3;
    logic [7:0] status;
    logic [15:0] tag;
    logic [63:0] detail;
    int handbacks_before = count_events(mz_pkg::EVT_HANDBACK);
    // A message for an install without data completes and is acknowledged before the
    // handback, so that a RST or FIN does not meet it
    data_for_session(sid);
    for (
        int i = 0;
        i < 40000 && (sends_of(
            sid
        ) > 0 || env.model.sessions[sid].snd_una != env.model.sessions[sid].snd_nxt);
        i += 10
    ) begin
      retire_sends();
      env.wait_cycles(10);
    end
    // Only the wire tells the model when a message started, so let every queued one start
    for (
        int i = 0;
        i < 40000 && (env.model.waiting[sid].size() > 0 || sends_of(sid) > 0 && kind == 0);
        i += 10
    ) begin
      retire_sends();
      env.wait_cycles(10);
    end
    if (env.model.waiting[sid].size() > 0) return;
    case (kind)
      0: begin
        handback(sid, tag);
        late_done_status(tag, status, detail);
        check(status == 8'h00, $sformatf("SESS_HANDBACK of session %0d", sid));
      end
      1: env.peer.send_rst(sid);
      default: env.peer.send_fin(sid);
    endcase
    wait_events(mz_pkg::EVT_HANDBACK, handbacks_before + 1, 300000);
    for (int i = 0; i < 400000 && sends_of(sid) > 0; i += 10) begin
      retire_sends();
      env.wait_cycles(10);
    end
    handbacks[kind]++;
    open_random(sid, new_mode, status);
    check(status == 8'h00, $sformatf("session %0d installed again in mode %0d", sid, new_mode));
    reinstalls++;
    // Every install carries data, so that the capture checks see it
    table_lock.put();
    host_message(step);
    table_lock.get();
  endtask

  // The session has nothing queued, unacknowledged, predicted or on its way, so that a tick
  // meets settled window, congestion, ring and descriptor state
  task wait_quiet(int sid, output bit quiet);
    quiet = 1'b0;
    for (int i = 0; i < 20000 && !quiet; i += 10) begin
      mz_model_session session = env.model.sessions[sid];
      quiet = session.installed && !env.model.stopping[sid] && env.model.waiting[sid].size() == 0 &&
          !env.model.message_open(sid) && env.model.deferred[sid].size() == 0 &&
          session.snd_una == session.snd_nxt && env.mac_rx.backlog() == 0;
      foreach (env.model.frames[j]) if (env.model.frames[j].sid == sid) quiet = 1'b0;
      if (!quiet) env.wait_cycles(10);
    end
    // A fire's window check uses the state of four cycles earlier (the guide, Where requests
    // meet), and an ACK takes a few cycles through the receive path before that
    if (quiet) env.wait_cycles(64);
  endtask

  // The tick is clear of the rate bucket's refill edges, which the guide places to within one
  // timer tick of the period counted from the install. The model counts from the install's
  // DONE, so the guard adds the cycles from the install to its event.
  task rate_guard(int sid);
    mz_model_session session = env.model.sessions[sid];
    longint period = longint'(session.rate_period) * env.model.timer_tick;
    longint guard = 2 * longint'(env.model.timer_tick) + 200;
    if (session.rate_burst == 0 || period <= 4 * guard) return;
    for (int i = 0; i < 4 * guard; i++) begin
      longint phase = (mz_now() - session.rate_cycle) % period;
      if (phase >= guard && phase <= period - guard) return;
      env.wait_cycles(1);
    end
  endtask

  // One tick on the session's refusal trigger; the reason, -1 for FIRED, -2 for nothing
  task refusal_tick(int sid, output int reason);
    int trg = sid * TriggersPerSession + RefusalTrigger;
    longint price = longint'(prng.range(200)) - 100;
    longint qty = longint'(prng.range(1000));
    mz_tick hit = make_tick(refusal_instrument(sid), price, 1'b1, qty);
    mz_event outcome;
    send_tick(hit);
    ticks_sent++;
    hits_sent++;
    outcomes_expected++;
    wait_outcome(trg, hit.last_beat_cycle, outcome, 20000);
    outcomes_expected = outcomes_seen();
    reason = -2;
    if (outcome == null) return;
    reason = (outcome.etype == mz_pkg::EVT_FIRED) ? -1 : int'(outcome.beats[0][39:36]);
    env.wait_cycles(40);
    if (reason >= 0) settle_refused_frame(sid, hit.last_beat_cycle);
    settle_short_aborts(sid);
    env.scoreboard.flush();
  endtask

  // Ticks with acknowledgments held until the role's head check refuses one; a rate-limited
  // session takes its ticks with every fire acknowledged until the bucket is empty
  task head_run(int sid);
    mz_peer_session peer = env.peer.by_sid(sid);
    int role = role_of(sid);
    int goal = (role == RoleCwnd) ? mz_pkg::RSN_CWND : (role == RoleRing) ? mz_pkg::RSN_RING :
        (role == RoleDesc) ? mz_pkg::RSN_DESC : mz_pkg::RSN_RATE;
    int reason = -1;
    int count = 0;
    int in_flight;
    int bytes;
    if (role != RoleRate) env.peer.suspend_acks(sid, 1'b1);
    for (int i = 0; i < RunFires && reason != goal && reason > -2; i++) begin
      if (role == RoleRate) begin
        bit quiet;
        wait_quiet(sid, quiet);
        if (!quiet) break;
        rate_guard(sid);
      end
      refusal_tick(sid, reason);
      count++;
    end
    in_flight = env.model.sessions[sid].segment_ends.size();
    bytes = int'(env.model.sessions[sid].snd_nxt - env.model.sessions[sid].snd_una);
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.set_window(sid, peer.window_bytes);
    progress($sformatf(
             "session %0d: %0d ticks with %s, last outcome %0d with %0d segments (%0d bytes) unacknowledged in the model",
             sid,
             count,
             (role == RoleRate) ? "every fire acknowledged" : "acknowledgments held",
             reason,
             in_flight,
             bytes
             ));
  endtask

  // A peer window opened partly: the fire fits it or not, or with shut set it does not
  task window_run(int sid, bit shut);
    mz_peer_session peer = env.peer.by_sid(sid);
    int len = env.model.templates[2*sid].len + ((configs[sid].mode == mz_pkg::MODE_TCP) ? 0 : 22);
    int window = shut ? prng.range(len - 1, len / 2) : prng.range(2 * len, len / 2);
    int reason;
    env.peer.set_window(sid, window);
    for (int i = 0; i < 2000 && env.mac_rx.backlog() > 0; i++) env.wait_cycles(1);
    env.wait_cycles(64);
    refusal_tick(sid, reason);
    env.peer.set_window(sid, 16'hffff);
    progress($sformatf(
             "session %0d: window %0d bytes against a %0d-byte segment, outcome %0d",
             sid,
             window,
             len,
             reason
             ));
  endtask

  // The session's kill bit or the global kill set ahead of the tick
  task kill_run(int sid);
    bit all = prng.range(1);
    logic [63:0] mask = kill_mask;
    int reason;
    mask[sid] = 1'b1;
    if (all) write_reg(12'h008, 32'h3);
    else begin
      write_reg(12'h010, mask[31:0]);
      write_reg(12'h014, mask[63:32]);
    end
    env.wait_cycles(16);
    refusal_tick(sid, reason);
    write_reg(12'h008, kill_all_on ? 32'h3 : 32'h1);
    write_reg(12'h010, kill_mask[31:0]);
    write_reg(12'h014, kill_mask[63:32]);
    env.wait_cycles(16);
  endtask

  // The session's kill bit set a few cycles after the tick, while its frame may be on the
  // wire. The guide bounds no latency from the register write to the late kill check, so the
  // wire decides among a refusal at the hit, an abort by the checksum beat and a whole frame,
  // and the model replays the tick with that decision.
  task late_kill_run(int sid);
    int trg = sid * TriggersPerSession + RefusalTrigger;
    int delay = prng.range(24);
    logic [63:0] mask = kill_mask;
    logic [11:0] addr = (sid < 32) ? 12'h010 : 12'h014;
    longint price = longint'(prng.range(200)) - 100;
    mz_tick hit = make_tick(refusal_instrument(sid), price, 1'b1, 100);
    mz_event outcome;
    mz_frame_q frames;
    string decided;
    mask[sid] = 1'b1;
    env.model_ticks = 1'b0;
    // The replay below states the outcome itself
    env.model.open_outcomes = 1'b0;
    fork
      send_tick(hit);
      begin
        env.wait_cycles(delay);
        env.host.write_reg(addr, (sid < 32) ? mask[31:0] : mask[63:32]);
      end
    join
    ticks_sent++;
    hits_sent++;
    wait_outcome(trg, hit.last_beat_cycle, outcome, 20000);
    env.wait_cycles(60);
    env.host.write_reg(addr, (sid < 32) ? kill_mask[31:0] : kill_mask[63:32]);
    frames = frames_since(sid, hit.last_beat_cycle);
    if (outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
        outcome.beats[0][39:36] == mz_pkg::RSN_KILL && frames.size() > 0 && frames[0].aborted) begin
      env.model.late_kill_beat[sid] = (frames[0].size() - 1) / 8;
      env.model.tick(hit);
      env.model.late_kill_beat[sid] = -1;
      late_aborts++;
      decided = $sformatf("aborted on beat %0d", (frames[0].size() - 1) / 8);
    end else if (outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
                 outcome.beats[0][39:36] == mz_pkg::RSN_KILL) begin
      logic [63:0] current = env.model.kill_mask;
      env.model.kill_mask = mask;
      env.model.tick(hit);
      env.model.kill_mask = current;
      decided = "refused at the hit";
    end else begin
      env.model.tick(hit);
      decided = (outcome != null && outcome.etype == mz_pkg::EVT_FIRED) ? "left whole" :
          "refused for another reason";
    end
    env.model_ticks = 1'b1;
    env.model.open_outcomes = 1'b1;
    settle_short_aborts(sid);
    env.scoreboard.flush();
    outcomes_expected = outcomes_seen();
    progress($sformatf("session %0d: kill %0d cycles into the tick, %s", sid, delay, decided));
  endtask

  // One refusal step on a refusal session, with ticks held off the other sessions
  task refusal_step(int sid, int action, bit shut = 1'b0);
    int trg = sid * TriggersPerSession + RefusalTrigger;
    bit quiet;
    logic [7:0] status;
    // A closed window holds a queued message and the trigger command an ARM would need
    if (!configs.exists(sid) || !refusal_session(sid) || never_quiet.exists(sid) || window_closed())
      return;
    table_lock.get();
    wait_quiet(sid, quiet);
    // A session that the model and the engine disagree on stays busy in the model
    if (!quiet) begin
      never_quiet[sid] = 1'b1;
      progress($sformatf("session %0d never went quiet, no more refusal steps on it", sid));
    end
    if (quiet && !(env.model.triggers[trg].armed &&
                   env.model.triggers[trg].generation == env.model.sessions[sid].generation)) begin
      // A reinstall or spent fires left the trigger unarmed
      if (env.model.triggers[trg].armed) begin
        logic [15:0] tag;
        logic [63:0] detail;
        disarm(trg, tag);
        late_done_status(tag, status, detail);
      end
      refusal_trigger(sid, status);
      quiet = (status == 8'h00);
    end
    if (quiet) begin
      refusal_steps[action]++;
      case (action)
        0: head_run(sid);
        1: window_run(sid, shut);
        2: kill_run(sid);
        default: late_kill_run(sid);
      endcase
    end
    table_lock.put();
  endtask

  // A refusal session picked by a step
  function int refusal_sid(int choice);
    int found[$];
    for (int sid = 0; sid < sessions; sid++) if (refusal_session(sid)) found.push_back(sid);
    if (found.size() == 0) return -1;
    return found[choice%found.size()];
  endfunction

  // The capture checks want data on every install, so a session that has sent none gets a
  // short message
  task data_for_session(int sid);
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_random_step  step;
    if (!configs.exists(sid) || peer == null || peer.data_segments != data_at_install[sid]) return;
    step = new();
    step.sessions = sessions;
    step.max_length = 200;
    step.draw(prng);
    step.session = sid;
    step.choice  = 0;
    progress($sformatf(
             "session %0d: a message of %0d bytes, its install has sent no data", sid, step.length
             ));
    host_message(step, 1'b1);
  endtask

  task data_for_idle_sessions();
    foreach (configs[sid]) data_for_session(sid);
  endtask

  // Count the refusal reasons and aborts, and run refusal steps for any the seed has not
  // reached, so that every seed reaches each
  task refusal_coverage();
    int reasons[Reasons];
    int abort_beats[int];
    int wanted[$] = '{
        mz_pkg::RSN_PEER_WINDOW,
        mz_pkg::RSN_CWND,
        mz_pkg::RSN_RING,
        mz_pkg::RSN_RATE,
        mz_pkg::RSN_KILL,
        mz_pkg::RSN_DESC
    };
    // Windows closed and acknowledgments held by the traffic would keep sessions busy
    foreach (env.peer.sessions[i]) begin
      mz_peer_session peer = env.peer.sessions[i];
      env.peer.suspend_acks(peer.sid, 1'b0);
      if (peer.window_bytes == 0) env.peer.set_window(peer.sid, 32'hffff << peer.wscale);
    end
    env.peer.flush_acks();
    never_quiet.delete();
    count_reasons(traffic_reasons);
    foreach (traffic_reasons[i])
      progress($sformatf("REFUSED with %s from the traffic: %0d", reason_name(i), traffic_reasons[i]
               ));
    progress($sformatf(
             "aborted frames from the traffic: %0d, %0d fires decided by the wire, %0d window changes, %0d kill races",
             env.mac_tx.aborted_frames,
             env.model.open_fires,
             window_changes,
             kill_races
             ));
    // A kill left on by the traffic would refuse every tick of the steps below
    kill_all_on = 1'b0;
    kill_mask   = '0;
    write_reg(12'h008, 32'h1);
    write_reg(12'h010, 32'h0);
    write_reg(12'h014, 32'h0);
    env.wait_cycles(16);
    for (int round = 0; round < 3; round++) begin
      bit missing = 1'b0;
      count_reasons(reasons);
      if (env.mac_tx.aborted_frames == 0) missing = 1'b1;
      foreach (wanted[i]) if (reasons[wanted[i]] == 0) missing = 1'b1;
      if (!missing) break;
      progress("refusal steps for the reasons not reached yet");
      for (int sid = 0; sid < sessions; sid++) begin
        if (!refusal_session(sid)) continue;
        refusal_step(sid, 0);
        refusal_step(sid, 1, reasons[mz_pkg::RSN_PEER_WINDOW] == 0);
        refusal_step(sid, 2);
        refusal_step(sid, 3);
      end
    end
    count_reasons(reasons);
    foreach (reasons[i]) progress($sformatf("REFUSED with %s: %0d", reason_name(i), reasons[i]));
    progress($sformatf(
             "aborted frames: %0d, %0d of them by a kill on the wire",
             env.mac_tx.aborted_frames,
             late_aborts
             ));
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.aborted && frame.abort_cause == "tuser" && frame.size() > 0)
        abort_beats[(frame.size()-1)/8]++;
    end
    foreach (abort_beats[beat])
      progress($sformatf("aborts on beat %0d: %0d", beat, abort_beats[beat]));
    progress($sformatf(
             "refusal steps: %0d head runs, %0d windows, %0d kills, %0d kills on the wire",
             refusal_steps[0],
             refusal_steps[1],
             refusal_steps[2],
             refusal_steps[3]
             ));
    foreach (wanted[i])
      check(reasons[wanted[i]] > 0, $sformatf(
            "the seed reaches a REFUSED with %s", reason_name(wanted[i])));
    check(env.mac_tx.aborted_frames > 0, "the seed reaches an aborted frame");
  endtask

  function string reason_name(int reason);
    mz_pkg::refuse_reason_e value = mz_pkg::refuse_reason_e'(reason);
    return value.name();
  endfunction

  function void count_reasons(ref int reasons[Reasons]);
    foreach (reasons[i]) reasons[i] = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      int reason = int'(item.beats[0][39:36]);
      if (item.etype == mz_pkg::EVT_REFUSED && reason < Reasons) reasons[reason]++;
    end
  endfunction

  task setup();
    logic [7:0] status;
    instrument_count = 2 * sessions;
    for (int i = 0; i < instrument_count; i++) instruments[i] = 32'h00c0_0000 + 32'(i * 977);
    if (mode == "net") begin
      env.ddr.set_read_latency(100, 160);
      env.mac_tx.stall_percent = 10;
      env.ddr.ready_stall_percent = 10;
      // Timer ticks of 0.1 us bring timeouts and persist probes into the run
      set_timers(58, 400, 200, 20000, 8);
      write_reg(12'h044, 32'd300);
    end
    // A limit a few long messages deep, so that fires held behind a window can go stale
    write_reg(12'h048, 32'(prng.range(12000, 4000)));
    for (int sid = 0; sid < sessions; sid++) begin
      open_random(sid, refusal_session(sid) ? sid / 3 % 3 : sid % 3, status);
      check(status == 8'h00, $sformatf("session %0d installed", sid));
      load_random(2 * sid, sid, status, refusal_session(sid) ? RefusalBodyMin : 16);
      check(status == 8'h00, $sformatf("template %0d loaded", 2 * sid));
      load_random(2 * sid + 1, sid, status);
      check(status == 8'h00, $sformatf("template %0d loaded", 2 * sid + 1));
      if (refusal_session(sid)) begin
        refusal_trigger(sid, status);
        check(status == 8'h00, $sformatf("refusal trigger of session %0d armed", sid));
        continue;
      end
      for (int i = 0; i < (host_only(sid) ? 0 : 4); i++) begin
        int trg = sid * TriggersPerSession + i;
        arm_random(sid, trg, status);
        check(status == 8'h00, $sformatf("trigger %0d armed", trg));
      end
    end
  endtask

  // Fill the trigger table to 75% with triggers on instruments that no tick carries,
  // armed in long command bursts
  task fill_table();
    logic [127:0] burst[$];
    logic [15:0] strb[$];
    logic [1:0] resp;
    int target = mz_pkg::CfgTriggers * 3 / 4 - sessions * 4;
    int done_before = count_events(mz_pkg::EVT_DONE);
    int fill_templates[$];
    // Fillers on the templates of plain sessions only, or of every session
    for (int tmpl = 0; tmpl < 2 * sessions; tmpl++)
      if (!$test$plusargs("FILL_PLAIN") || configs[tmpl/2].mode == mz_pkg::MODE_TCP)
        fill_templates.push_back(tmpl);
    void'($value$plusargs("FILL_COUNT=%d", target));
    for (
        int trg = sessions * TriggersPerSession;
        fill_ids.size() < target && trg < mz_pkg::CfgTriggers;
        trg++
    )
      fill_ids.push_back(trg);
    progress($sformatf("filling the trigger table with %0d triggers", fill_ids.size()));
    foreach (fill_ids[i]) begin
      mz_pkg::cmd_arm_w1_t w1 = '0;
      logic [127:0] words[$];
      logic [15:0] tag = env.host.take_tag();
      int tmpl = fill_templates[prng.range(fill_templates.size()-1)];
      logic [31:0] instr = {8'h5a, 24'(prng.word())};
      w1.price = 64'd1;
      words = {
        arm_word0(
            mz_pkg::OP_ARM,
            fill_ids[i],
            tmpl,
            instr,
            1'b0,
            mz_pkg::COND_EQ,
            1,
            mz_pkg::SPEC_HEADER,
            tag
        ),
        w1
      };
      env.model.command(words);
      burst.push_back(words[0]);
      burst.push_back(words[1]);
      strb.push_back(16'hffff);
      strb.push_back(16'hffff);
      if (burst.size() == 128 || i == fill_ids.size() - 1) begin
        env.host.write_window(20'h00000, burst, strb, resp);
        check(resp == 2'b00, "command burst accepted");
        burst.delete();
        strb.delete();
      end
    end
    wait_events(mz_pkg::EVT_DONE, done_before + fill_ids.size(), 60 * fill_ids.size() + 5000);
    env.scoreboard.flush();
  endtask

  // Change the exchange's behaviour on a few sessions, with ticks held so that no fire
  // meets a window change
  task network_step();
    table_lock.get();
    for (int n = 0; n < 3; n++) begin
      int sid = prng.range(sessions - 1);
      mz_peer_session peer = env.peer.by_sid(sid);
      if (peer == null || !configs.exists(sid)) continue;
      case (prng.range(
          4
      ))
        0: begin
          peer.ack_delayed = !peer.ack_delayed;
          peer.ack_every   = prng.range(4, 2);
        end
        1: begin
          // Drop a few of the next data segments
          repeat (prng.range(
              2, 1
          )) begin
            int segment = peer.data_segments + prng.range(4);
            if (!(segment inside {peer.drop_list})) peer.drop_list.push_back(segment);
          end
          peer.drop_list.sort();
        end
        2: env.peer.reorder_next = 1'b1;
        3: begin
          // Close the window for a while, or open it again
          // Sessions without fires take any window; the others a closed or a full one
          if (host_only(sid)) env.peer.set_window(sid, prng.range(40000, 3000));
          else if (peer.window_bytes == 0) env.peer.set_window(sid, 32'hffff << peer.wscale);
          else if (sid % 2 == 1) env.peer.set_window(sid, 0);
        end
        default: begin
          env.peer.suspend_acks(sid, 1'b1);
          env.wait_cycles(prng.range(3000, 500));
          env.peer.suspend_acks(sid, 1'b0);
          env.peer.flush_acks();
        end
      endcase
      network_changes++;
    end
    env.mac_tx.stall_percent = prng.range(30);
    env.ddr.ready_stall_percent = prng.range(20);
    // Let the change and the descriptors it frees reach the engine before the next tick
    for (int i = 0; i < 2000 && env.mac_rx.backlog() > 0; i++) env.wait_cycles(1);
    env.wait_cycles(300);
    table_lock.put();
  endtask

  // Reset the engine in mid-traffic, then bring every session up again
  task reset_in_traffic();
    bit ready;
    logic [7:0] status;
    // Every install before the reset must have data in the capture
    data_for_idle_sessions();
    finish_sends();
    progress("reset in mid-traffic");
    foreach (env.peer.sessions[i]) env.peer.sessions[i].ack_suspended = 1'b1;
    for (int i = 0; i < 2000 && env.mac_rx.backlog() > 0; i++) env.wait_cycles(1);
    for (int i = 0; i < 5000 && !env.mac_tx.vif.in_frame; i++) env.wait_cycles(1);
    env.apply_reset(8);
    env.peer.sessions.delete();
    send_tags.delete();
    send_offsets.delete();
    send_lengths.delete();
    send_sessions.delete();
    raw_tags.delete();
    outcomes_expected = 0;
    kill_all_on = 1'b0;
    kill_mask = '0;
    configs.delete();
    never_quiet.delete();
    env.wait_ready(ready);
    check(ready, "engine ready after the reset in mid-traffic");
    write_reg(12'h008, 32'h1);
    setup();
  endtask

  task traffic();
    mz_random_step step = new();
    step.sessions   = sessions;
    step.max_length = (mode == "mix") ? 4000 : 2000;
    if (mode == "churn") begin
      step.weight[mz_random_step::STEP_ARM] = 12;
      step.weight[mz_random_step::STEP_DISARM] = 10;
      step.weight[mz_random_step::STEP_MODIFY] = 10;
      step.weight[mz_random_step::STEP_TMPL_LOAD] = 6;
      step.weight[mz_random_step::STEP_KILL] = 4;
      step.weight[mz_random_step::STEP_HOST_SEND] = 15;
    end
    if (mode == "sessions") step.weight[mz_random_step::STEP_REINSTALL] = 8;
    step.weight[mz_random_step::STEP_REFUSE] = 4;
    step.weight[mz_random_step::STEP_WINDOW] = 6;
    step.weight[mz_random_step::STEP_KILL_RACE] = 5;
    for (int i = 0; i < steps; i++) begin
      step.draw(prng);
      case (step.kind)
        mz_random_step::STEP_TICKS: tick_burst(step.count);
        mz_random_step::STEP_HOST_SEND: host_message(step);
        mz_random_step::STEP_RAW_SEND: raw_frame(step);
        mz_random_step::STEP_WAIT: env.wait_cycles(step.pause);
        mz_random_step::STEP_REFUSE: refusal_step(refusal_sid(step.choice), step.count % 4);
        mz_random_step::STEP_WINDOW: window_step(step);
        mz_random_step::STEP_KILL_RACE: kill_race(step);
        default: table_step(step);
      endcase
      if (mode == "reset" && i == steps / 2) reset_in_traffic();
      if (mode == "net" && i % 40 == 20) network_step();
      if (i % 50 == 49)
        progress($sformatf(
                 "step %0d: %0d ticks, %0d hits, %0d host sends, %0d raw frames",
                 i + 1,
                 ticks_sent,
                 hits_sent,
                 host_sends,
                 raw_sends
                 ));
    end
  endtask

  // A lost segment at the end of a session's traffic comes back only with a timeout, so wait
  // until the peer holds every byte the engine committed
  task wait_delivered();
    int behind = 0;
    for (int i = 0; i < 400000; i += 100) begin
      behind = 0;
      foreach (env.peer.sessions[j]) begin
        mz_peer_session  peer = env.peer.sessions[j];
        mz_model_session session = env.model.sessions[peer.sid];
        if (session.installed && !peer.closed && peer.rcv_nxt != session.snd_nxt) behind++;
      end
      if (behind == 0) break;
      env.wait_cycles(100);
    end
    check(behind == 0, $sformatf("%0d sessions with bytes the peer never received", behind));
  endtask

  // Wait for every send to complete
  task finish_sends();
    for (int i = 0; i < 200000 && send_tags.size() > 0; i += 100) begin
      retire_sends();
      env.wait_cycles(100);
    end
    retire_sends();
    check(send_tags.size() == 0, $sformatf("%0d sends never completed", send_tags.size()));
  endtask

  task body();
    if (!$value$plusargs("MODE=%s", mode)) mode = "mix";
    if (!$value$plusargs("SESSIONS=%d", sessions)) sessions = 12;
    if (!$value$plusargs("STEPS=%d", steps)) steps = 300;
    next_offset = MessageBase;
    next_port   = 30000;
    kill_mask   = '0;
    kill_all_on = 1'b0;
    progress($sformatf("mode %s, %0d sessions, %0d steps", mode, sessions, steps));
    // Ticks meet ACKs, window updates, kills and refill edges, so the wire decides those
    // fires within the guide's bounds
    env.model.open_outcomes = 1'b1;
    setup();
    if (mode == "churn") fill_table();
    traffic();
    refusal_coverage();
    data_for_idle_sessions();
    // Open every window and let every ACK go, so that every send can complete
    foreach (env.peer.sessions[i]) begin
      mz_peer_session peer = env.peer.sessions[i];
      env.peer.suspend_acks(peer.sid, 1'b0);
      if (peer.window_bytes == 0) env.peer.set_window(peer.sid, 32'hffff << peer.wscale);
    end
    env.peer.flush_acks();
    finish_sends();
    wait_delivered();
    env.peer.flush_acks();
    drain();
    progress($sformatf(
             "%0d ticks, %0d hits, %0d host sends, %0d raw frames, %0d FIRED, %0d REFUSED",
             ticks_sent,
             hits_sent,
             host_sends,
             raw_sends,
             count_events(
                 mz_pkg::EVT_FIRED
             ),
             count_events(
                 mz_pkg::EVT_REFUSED
             )
             ));
    progress($sformatf(
             "%0d ARM, %0d DISARM, %0d MODIFY, %0d TMPL_LOAD, %0d kill changes, %0d network changes",
             arms,
             disarms,
             modifies,
             template_loads,
             kills,
             network_changes
             ));
    progress($sformatf(
             "%0d handbacks by SESS_HANDBACK, %0d by RST, %0d by FIN, %0d installs again",
             handbacks[0],
             handbacks[1],
             handbacks[2],
             reinstalls
             ));
    // Losses the peer made on purpose, under the key log number of the session's install
    foreach (env.peer.sessions[i]) begin
      mz_peer_session peer = env.peer.sessions[i];
      int logged_sid = peer.sid + mz_pkg::CfgSessions * (installs[peer.sid] - 1);
      foreach (peer.induced[j]) env.keylog.induced(logged_sid, peer.induced[j]);
    end
    check_capture();
    // A reset cuts the record on the wire, which never finishes
    run_checker(
        "check_tls.py", {
        env.run_name, ".pcap ", env.run_name, ".keylog", (mode == "reset") ? " --allow-partial" : ""
        });
    run_checker(
        "check_tshark.py", {
        env.run_name, ".pcap ", env.run_name, ".keylog", (mode == "net") ? " --late-acks" : ""});
  endtask
endclass
