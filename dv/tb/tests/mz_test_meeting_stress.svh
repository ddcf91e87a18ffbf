// Stops, drops and fires meeting at random

// Frames and outcomes of one install of a session
class mz_meeting_install;
  int sid;
  mz_session_cfg cfg;
  bit tls;
  logic [15:0] ip_next;
  logic [31:0] first_seq;
  logic [31:0] seq_end;
  // First copy of every data segment, by sequence number
  mz_bytes_t sent[logic [31:0]];
  int whole_frames;
  int aborted_frames;
  int resends;
  longint unsigned last_rec;
  bit rec_seen;
  // Stop of this install: kind, last beat of the RST, HANDBACK event
  int stop_kind;
  longint stop_cycle;
  mz_event handback;
  longint since;

  function new(int sid, mz_session_cfg cfg);
    this.sid = sid;
    this.cfg = cfg;
    tls = cfg.mode != mz_pkg::MODE_TCP;
    ip_next = cfg.ip_id;
    first_seq = cfg.snd_nxt;
    seq_end = cfg.snd_nxt;
    whole_frames = 0;
    aborted_frames = 0;
    resends = 0;
    rec_seen = 1'b0;
    stop_kind = -1;
    stop_cycle = -1;
    handback = null;
    since = mz_now();
  endfunction
endclass

// One trigger of the test and the ticks that hit it
class mz_meeting_trigger;
  int trg;
  int sid;
  mz_pkg::spec_e spec;
  bit armed;
  int fires_used;
  // Hits by their deadline, and outcomes seen
  longint deadlines[$];
  int outcomes;
  int fired;
  int refused;
  bit late_reported;

  function new(int trg, int sid, mz_pkg::spec_e spec);
    this.trg = trg;
    this.sid = sid;
    this.spec = spec;
    armed = 1'b0;
    fires_used = 0;
    outcomes = 0;
    fired = 0;
    refused = 0;
    late_reported = 1'b0;
  endfunction
endclass

// A command the test waits for
class mz_meeting_command;
  logic [15:0] tag;
  string what;
  int sid;
  int len;
  bit is_send;
  longint issued;
  mz_event done;
  bit judged;

  function new(logic [15:0] tag, string what, int sid, int len, bit is_send);
    this.tag = tag;
    this.what = what;
    this.sid = sid;
    this.len = len;
    this.is_send = is_send;
    issued = mz_now();
    done = null;
    judged = 1'b0;
  endfunction
endclass

class mz_test_meeting_stress extends mz_recovery_test;
  typedef enum int {
    STOP_RST,
    STOP_FIN,
    STOP_HOST,
    STOP_DDR_WRITE,
    STOP_DDR_READ
  } stop_e;

  // Interface guide, Handback: a session stops 22 cycles after the RST's last beat, and
  // segments and frames of other sessions waiting in the timer unit add up to 36 cycles
  // plus one per session
  localparam int StopAfterRst = 22 + 36 + mz_pkg::CfgSessions;
  // Interface guide, The fire path: tick to wire with spec = header on an idle port
  localparam int TickToWire = 12;
  // Interface guide, The fire path: a second fire of one tick on one session starts within
  // 3 cycles of the first frame's last beat
  localparam int SecondFire = 3;
  // Interface guide, Receive path: a duplicate ACK for payload at another sequence number
  // follows the segment's last beat within 200 cycles on an idle port
  localparam int DupAckIdle = 200;
  // FIRE_WAIT_LIMIT the test writes. A hit is refused with STALE after that wait, or its
  // frame is taken. It then waits at most for one frame ahead (1,518 bytes) and a resend
  // read ahead of it (220 cycles), and sends its own (at most 278 + 22 + 70 bytes of
  // headers), at the line pacing of 125/23 bytes a cycle and at most half the cycles
  // lost to MAC backpressure: (1,518 + 370 + 40) * 23 / 125 * 2 + 220 is about 930 cycles.
  // The bound adds the event path and rounds up to 1,500.
  localparam int FireWaitLimit = 3000;
  localparam int HitBound = FireWaitLimit + 1500;
  // Interface guide, Handback: a HANDBACK for RST on an idle port within ceil(mss / 8) + 64
  // cycles of the latest of the RST, the session's frame, its ring writes and resend reads
  localparam int HandbackSlack = 64;
  localparam int TemplateMax = 64;
  localparam logic [31:0] InstrBase = 32'h0088_0000;
  localparam int KeySets = 64;

  mz_prng prng;
  // The tick port has one driver at a time
  semaphore feed_lock;
  int sessions;
  int rounds;
  int calm_rounds;
  bit formal;
  mz_meeting_install installs[int];
  mz_meeting_install by_port[int];
  mz_meeting_trigger triggers[$];
  mz_bytes_t bodies[int];
  mz_meeting_command commands[$];
  mz_event done_events[int];
  int next_port;
  int key_index;
  int install_count[int];
  // Monitor positions in the frame and event logs
  int frame_index;
  int event_index;
  mz_bytes_t raw_expected[$];
  int raw_seen;
  int send_base;
  int send_next;
  bit monitor_on;
  // Sessions whose ticks stop because their stop may be under way
  bit no_ticks[int];
  // Counters of the run
  int stops[5];
  int stop_misses;
  int ticks_sent;
  int hits_expected;
  int host_sends;
  int raw_sends;
  int dup_runs;
  int round_ticks;
  int stale_seen;
  int session_refusals;
  int resend_frames;
  int aborted_seen;
  int raw_events;
  longint worst_tick;
  longint worst_handback_margin;
  bit handback_margin_seen;

  function new(mz_tb_env env);
    int seed;
    super.new(env, "meeting_stress");
    watchdog_cycles = 4000000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    prng = new(longint'(seed) ^ 64'h6d65_6574);
    feed_lock = new(1);
    formal = mz_pkg::CfgSessions <= 4;
    next_port = 31000;
    key_index = 0;
    frame_index = 0;
    event_index = 0;
    raw_seen = 0;
    monitor_on = 1'b0;
    stop_misses = 0;
    ticks_sent = 0;
    hits_expected = 0;
    host_sends = 0;
    raw_sends = 0;
    dup_runs = 0;
    stale_seen = 0;
    session_refusals = 0;
    resend_frames = 0;
    aborted_seen = 0;
    raw_events = 0;
    worst_tick = 0;
    worst_handback_margin = 0;
    handback_margin_seen = 1'b0;
    foreach (stops[i]) stops[i] = 0;
  endfunction

  function logic [31:0] instr_of(int sid);
    return InstrBase + 32'(sid);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Wire and event monitor

  function mz_meeting_install install_of_frame(mz_frame frame, mz_segment segment);
    if (segment.tuple_valid && by_port.exists(int'(segment.src_port)))
      return by_port[int'(segment.src_port)];
    // A frame cut before its ports: the destination MAC names the session
    if (frame.aborted && frame.size() >= 6) begin
      logic [47:0] mac = 48'(mz_get_be(frame.data, 0, 6));
      foreach (installs[sid]) if (installs[sid].cfg.peer_mac == mac) return installs[sid];
    end
    return null;
  endfunction

  function void frame_seen(mz_frame frame);
    mz_segment segment = mz_parse_frame(frame.data);
    mz_meeting_install inst;
    int len;
    if (frame.aborted && frame.abort_cause == "reset") return;
    // Raw frames leave whole and unchanged, in command order
    if (!frame.aborted && frame.size() >= 14 && frame.data[12] == 8'h08 && frame.data[13] == 8'h06)
    begin
      if (raw_expected.size() == 0) check(1'b0, $sformatf("raw frame %0d unexpected", frame.index));
      else begin
        mz_bytes_t want = raw_expected.pop_front();
        check(want == frame.data, $sformatf(
              "raw frame %0d at cycle %0d carries the bytes of the next RAW_SEND",
              frame.index,
              frame.first_valid_cycle
              ));
      end
      raw_seen++;
      return;
    end
    inst = install_of_frame(frame, segment);
    if (inst == null) begin
      check(1'b0, $sformatf(
            "frame %0d at cycle %0d (%0d bytes, %s) of no session",
            frame.index,
            frame.first_valid_cycle,
            frame.size(),
            frame.aborted ? "aborted" : "whole"
            ));
      return;
    end
    check_stopped(inst, frame);
    if (frame.aborted) begin
      aborted_seen++;
      inst.aborted_frames++;
      // Interface guide, MAC transmit: an aborted fire frame ends at or before beat 6; only
      // a resend may end later
      if (frame.size() > 56)
        check(segment.tuple_valid && $signed(segment.seq - inst.seq_end) < 0, $sformatf(
              "session %0d: frame %0d aborted after %0d bytes is no resend (seq 0x%08x, end 0x%08x)",
              inst.sid,
              frame.index,
              frame.size(),
              segment.seq,
              inst.seq_end
              ));
      return;
    end
    inst.whole_frames++;
    check(segment.valid && segment.ip_sum_ok && segment.tcp_sum_ok, $sformatf(
          "session %0d: frame %0d has good checksums", inst.sid, frame.index));
    // Interface guide, Frames: the IP ID advances by one for every frame that leaves whole
    if (segment.ip_id != inst.ip_next)
      check(1'b0, $sformatf(
            "session %0d: frame %0d at cycle %0d has IP ID 0x%04x, expected 0x%04x (seq 0x%08x, %0d bytes)",
            inst.sid,
            frame.index,
            frame.first_valid_cycle,
            segment.ip_id,
            inst.ip_next,
            segment.seq,
            segment.payload.size()
            ));
    inst.ip_next = segment.ip_id + 16'd1;
    len = segment.payload.size();
    if (len == 0) begin
      // Pure ACK or probe: snd_nxt, or snd_una - 1 for a probe
      check($signed(segment.seq - (inst.first_seq - 32'd1)) >= 0 && $signed(
            inst.seq_end - segment.seq) >= 0, $sformatf(
            "session %0d: control frame %0d has seq 0x%08x outside 0x%08x to 0x%08x",
            inst.sid,
            frame.index,
            segment.seq,
            inst.first_seq - 32'd1,
            inst.seq_end
            ));
      return;
    end
    if (segment.seq == inst.seq_end) begin
      inst.sent[segment.seq] = segment.payload;
      inst.seq_end += 32'(len);
    end else if (inst.sent.exists(segment.seq)) begin
      // Interface guide, Retransmission: a resend repeats the segment byte for byte
      inst.resends++;
      resend_frames++;
      check(inst.sent[segment.seq] == segment.payload, $sformatf(
            "session %0d: resend at 0x%08x repeats the first copy", inst.sid, segment.seq));
      check((segment.flags & (TcpFlagPsh | TcpFlagFin | TcpFlagRst)) == 0, $sformatf(
            "session %0d: resend at 0x%08x carries ACK alone", inst.sid, segment.seq));
    end else
      check(1'b0, $sformatf(
            "session %0d: frame %0d at cycle %0d has seq 0x%08x (%0d bytes), next is 0x%08x",
            inst.sid,
            frame.index,
            frame.first_valid_cycle,
            segment.seq,
            len,
            inst.seq_end
            ));
  endfunction

  // Interface guide, Handback: no frame of a stopped session starts after its stop. RST
  // stops it within StopAfterRst cycles of the RST's last beat; every stop ends before its
  // HANDBACK event.
  function void check_stopped(mz_meeting_install inst, mz_frame frame);
    if (inst.stop_kind == STOP_RST && inst.stop_cycle >= 0)
      check(frame.first_valid_cycle <= inst.stop_cycle + StopAfterRst, $sformatf(
            "session %0d: frame %0d (%s, %0d bytes) started at cycle %0d, %0d cycles after the RST's last beat at %0d, limit %0d",
            inst.sid,
            frame.index,
            frame.aborted ? "aborted" : "whole",
            frame.size(),
            frame.first_valid_cycle,
            frame.first_valid_cycle - inst.stop_cycle,
            inst.stop_cycle,
            StopAfterRst
            ));
    if (inst.handback != null)
      check(frame.first_valid_cycle < inst.handback.cycle, $sformatf(
            "session %0d: frame %0d started at cycle %0d after the HANDBACK at %0d",
            inst.sid,
            frame.index,
            frame.first_valid_cycle,
            inst.handback.cycle
            ));
  endfunction

  function mz_meeting_trigger trigger_of(int trg);
    foreach (triggers[i]) if (triggers[i].trg == trg) return triggers[i];
    return null;
  endfunction

  function void event_seen(mz_event item);
    case (item.etype)
      mz_pkg::EVT_DONE: begin
        int tag = int'(item.beats[0][31:16]);
        if (done_events.exists(tag)) check(1'b0, $sformatf("second DONE of tag %0d", tag));
        done_events[tag] = item;
      end
      mz_pkg::EVT_FIRED, mz_pkg::EVT_REFUSED: outcome_seen(item);
      mz_pkg::EVT_HANDBACK: begin
        int sid = int'(item.beats[0][21:16]);
        if (!installs.exists(sid) || installs[sid].handback != null)
          check(1'b0, $sformatf("HANDBACK of session %0d at cycle %0d unexpected", sid, item.cycle
                ));
        else installs[sid].handback = item;
      end
      // Interface guide, Receive path: a frame of a session handed back goes to the host
      mz_pkg::EVT_RX_RAW: begin
        mz_segment segment = mz_parse_frame(item.payload);
        int port = int'(segment.dst_port);
        raw_events++;
        check(
            segment.tuple_valid && by_port.exists(port) && by_port[port].stop_kind >= 0, $sformatf(
            "RX_RAW at cycle %0d carries a frame of no stopped session (port %0d)", item.cycle, port
            ));
      end
      default: check(1'b0, $sformatf("event %s unexpected", item.describe()));
    endcase
  endfunction

  function void outcome_seen(mz_event item);
    int trg = int'(item.beats[0][35:24]);
    int sid = int'(item.beats[0][21:16]);
    mz_meeting_trigger trigger = trigger_of(trg);
    mz_meeting_install inst = installs.exists(sid) ? installs[sid] : null;
    if (trigger == null || inst == null || trigger.sid != sid) begin
      check(1'b0, $sformatf("outcome of trigger %0d session %0d unexpected", trg, sid));
      return;
    end
    trigger.outcomes++;
    if (trigger.outcomes > trigger.deadlines.size())
      check(1'b0, $sformatf(
            "trigger %0d: outcome %0d at cycle %0d for %0d hits",
            trg,
            trigger.outcomes,
            item.cycle,
            trigger.deadlines.size()
            ));
    if (item.etype == mz_pkg::EVT_REFUSED) begin
      int reason = int'(item.beats[0][39:36]);
      trigger.refused++;
      if (reason == mz_pkg::RSN_STALE) stale_seen++;
      if (reason == mz_pkg::RSN_SESSION) session_refusals++;
      // No kill and no rate limit in this test
      check(reason != mz_pkg::RSN_KILL && reason != mz_pkg::RSN_RATE && reason <= 8, $sformatf(
            "trigger %0d refused with reason %0d", trg, reason));
      check(int'(item.beats[0][52:44]) == sid, $sformatf(
            "REFUSED of trigger %0d names template %0d", trg, item.beats[0][52:44]));
      return;
    end
    trigger.fired++;
    begin
      int tmpl = int'(item.beats[0][48:40]);
      longint unsigned rec = item.beats[0][127:64];
      logic [31:0] seq = item.beats[1][111:80];
      int fired_len = int'(item.beats[1][127:112]);
      int len = bodies[sid].size() + (inst.tls ? 22 : 0);
      check(tmpl == sid, $sformatf("FIRED of trigger %0d names template %0d", trg, tmpl));
      check(fired_len == len, $sformatf(
            "FIRED of trigger %0d has len %0d, template gives %0d", trg, fired_len, len));
      // The frame it reports left whole before the event
      if (!inst.sent.exists(seq)) begin
        check(1'b0, $sformatf(
              "FIRED of trigger %0d at cycle %0d: no frame of session %0d at seq 0x%08x",
              trg,
              item.cycle,
              sid,
              seq
              ));
      end else begin
        mz_bytes_t payload = inst.sent[seq];
        check(payload.size() == len, $sformatf(
              "FIRED of trigger %0d: frame at 0x%08x has %0d bytes", trg, seq, payload.size()));
        if (!inst.tls)
          check(payload == bodies[sid], $sformatf(
                "FIRED of trigger %0d: frame carries the template body", trg));
      end
      // Each fire of a TLS session takes the next record of its own
      if (inst.tls) begin
        check(!inst.rec_seen || rec > inst.last_rec, $sformatf(
              "session %0d: FIRED record %0d after record %0d", sid, rec, inst.last_rec));
        inst.rec_seen = 1'b1;
        inst.last_rec = rec;
      end else check(rec == 0, $sformatf("plain FIRED of trigger %0d has record 0", trg));
    end
  endfunction

  // Every hit resolves within HitBound cycles of its tick
  function void check_deadlines();
    foreach (triggers[i]) begin
      mz_meeting_trigger trigger = triggers[i];
      int due = 0;
      foreach (trigger.deadlines[j]) if (trigger.deadlines[j] < mz_now()) due++;
      if (due > trigger.outcomes && !trigger.late_reported) begin
        trigger.late_reported = 1'b1;
        check(1'b0, $sformatf(
              "trigger %0d (session %0d): %0d hits due by cycle %0d, %0d outcomes",
              trigger.trg,
              trigger.sid,
              due,
              mz_now(),
              trigger.outcomes
              ));
      end
    end
  endfunction

  task monitor();
    forever begin
      env.wait_cycles(1);
      if (!monitor_on) continue;
      while (frame_index < env.mac_tx.history.size()) begin
        frame_seen(env.mac_tx.history[frame_index]);
        frame_index++;
      end
      while (event_index < env.host.event_log.size()) begin
        event_seen(env.host.event_log[event_index]);
        event_index++;
      end
      check_deadlines();
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Commands

  task send_command(logic [127:0] words[$], string what, int sid, int len, bit is_send,
                    output mz_meeting_command item);
    item = new(words[0][31:16], what, sid, len, is_send);
    commands.push_back(item);
    command(words);
  endtask

  function logic [127:0] send_word(int sid, int offset, int len, bit raw, logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    word.opcode = raw ? mz_pkg::OP_RAW_SEND : mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(sid);
    word.hbuf_offset = 16'(offset);
    word.len = 16'(len);
    return word;
  endfunction

  function void take_done(mz_meeting_command item);
    if (item.done == null && done_events.exists(int'(item.tag))) begin
      item.done = done_events[int'(item.tag)];
      done_events.delete(int'(item.tag));
    end
  endfunction

  task wait_command(mz_meeting_command item, int limit);
    for (int i = 0; i < limit && item.done == null; i++) begin
      take_done(item);
      if (item.done == null) env.wait_cycles(1);
    end
    check(item.done != null, $sformatf(
          "%s (tag %0d) completes within %0d cycles", item.what, item.tag, limit));
  endtask

  task expect_status(mz_meeting_command item, int limit, logic [7:0] status);
    wait_command(item, limit);
    if (item.done != null)
      check(
          item.done.beats[0][47:40] == status, $sformatf(
          "%s completed with 0x%02x, expected 0x%02x", item.what, item.done.beats[0][47:40], status
          ));
  endtask

  // A send range in the host buffer of this round, or -1 when it is full
  function int buffer_range(int len);
    int offset = send_next;
    if (offset + len > mz_pkg::CfgHostBufBytes) return -1;
    send_next = offset + (len + 15) / 16 * 16;
    return offset;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sessions and triggers

  function mz_session_cfg session_config(int sid, int mode_choice);
    mz_session_cfg cfg = new(sid);
    cfg.mss = formal ? prng.range(160, 64) : prng.range(1460, 200);
    cfg.ts_on = prng.range(1);
    cfg.vlan_on = (prng.range(3) == 0);
    cfg.peer_wscale = 7;
    cfg.peer_wnd = 16'hffff;
    cfg.own_wscale = 7;
    cfg.rcv_wnd = 16'd1024;
    cfg.cwnd_floor = prng.range(10, 4);
    cfg.local_port = 16'(next_port);
    next_port++;
    cfg.snd_nxt = prng.word();
    cfg.rcv_nxt = prng.word();
    cfg.ip_id = 16'(prng.word());
    cfg.ts_offset = prng.word();
    cfg.ring_log2 = 20;
    cfg.ring_base = 40'h00_0010_0000 * 40'(sid + 1);
    cfg.rec_seq = (mode_choice == 0) ? 0 : longint'(prng.range(250));
    return cfg;
  endfunction

  // Install a session in plain TCP (0) or TLS (1, 2), load its template, arm its triggers
  task bring_up(int sid, int mode_choice);
    mz_session_cfg cfg = session_config(sid, mode_choice);
    mz_meeting_command item;
    mz_meeting_install inst;
    mz_patch_cfg none[$];
    mz_bytes_t body;
    logic [15:0] tag;
    int len = prng.range(TemplateMax, 1);
    if (!install_count.exists(sid)) install_count[sid] = 0;
    cfg.sid = sid + mz_pkg::CfgSessions * install_count[sid];
    if (mode_choice == 0) log_plain(cfg);
    else begin
      // Suites alternate with the key sets, so pick a set of the wanted suite
      int index = key_index % KeySets;
      if ((index % 2) != (mode_choice - 1)) index = (index + 1) % KeySets;
      key_index = index + 1;
      tls_session(cfg, index);
    end
    cfg.sid = sid;
    install_count[sid]++;
    inst = new(sid, cfg);
    installs[sid] = inst;
    by_port[int'(cfg.local_port)] = inst;
    install(cfg, tag);
    item = new(tag, $sformatf("SESS_INSTALL of session %0d", sid), sid, 0, 1'b0);
    commands.push_back(item);
    expect_status(item, 20000, mz_pkg::ST_OK);
    progress($sformatf(
             "session %0d installed in %s, mss %0d, port %0d, template of %0d bytes",
             sid,
             cfg.mode.name(),
             cfg.mss,
             cfg.local_port,
             len
             ));
    env.peer.suspend_acks(sid, 1'b0);
    no_ticks.delete(sid);
    // A template without fields, so that a plain fire carries the body itself
    for (int i = 0; i < len; i++) body.push_back(8'h20 + 8'(prng.range(94)));
    bodies[sid] = body;
    template_load(sid, sid, body, none, TemplateMax * sid, tag);
    item = new(tag, $sformatf("TMPL_LOAD of template %0d", sid), sid, 0, 1'b0);
    commands.push_back(item);
    expect_status(item, 20000, mz_pkg::ST_OK);
    foreach (triggers[i]) if (triggers[i].sid == sid) arm_trigger(triggers[i]);
  endtask

  task arm_trigger(mz_meeting_trigger trigger);
    logic [15:0] tag;
    mz_meeting_command item;
    arm(trigger.trg, trigger.sid, instr_of(trigger.sid), 1'b1, mz_pkg::COND_ANY, 64'sd0, 255,
        trigger.spec, tag);
    item = new(tag, $sformatf("ARM of trigger %0d", trigger.trg), trigger.sid, 0, 1'b0);
    commands.push_back(item);
    expect_status(item, 20000, mz_pkg::ST_OK);
    trigger.armed = 1'b1;
    trigger.fires_used = 0;
  endtask

  // DISARM after every outcome is in: nothing of the trigger may be outstanding
  task disarm_trigger(mz_meeting_trigger trigger);
    logic [15:0] tag;
    mz_meeting_command item;
    disarm(trigger.trg, tag);
    item = new(tag, $sformatf("DISARM of trigger %0d", trigger.trg), trigger.sid, 0, 1'b0);
    commands.push_back(item);
    wait_command(item, 20000);
    if (item.done != null) begin
      logic [7:0] status = item.done.beats[0][47:40];
      check(status == mz_pkg::ST_OK || status == 8'h06, $sformatf(
            "DISARM of trigger %0d completed with 0x%02x", trigger.trg, status));
      check(status != mz_pkg::ST_OK || item.done.beats[0][79:72] == 0, $sformatf(
            "DISARM of trigger %0d counts %0d fires outstanding after every outcome",
            trigger.trg,
            item.done.beats[0][79:72]
            ));
    end
    trigger.armed = 1'b0;
  endtask

  // Triggers: a spec = header one per session first, then spec = none ones, so a tick's
  // header hit is the oldest of its session. The formal build has 4 IDs.
  function void make_triggers();
    int count = 2 * sessions;
    if (count > mz_pkg::CfgTriggers) count = mz_pkg::CfgTriggers;
    for (int i = 0; i < count; i++) begin
      mz_pkg::spec_e spec = (i < sessions) ? mz_pkg::SPEC_HEADER : mz_pkg::SPEC_NONE;
      mz_meeting_trigger trigger;
      if (formal && i < sessions && i % 2 == 1) spec = mz_pkg::SPEC_NONE;
      trigger = new(i, i % sessions, spec);
      triggers.push_back(trigger);
    end
  endfunction

  function bit usable(int sid);
    return installs.exists(sid) && installs[sid].handback == null;
  endfunction

  function bit live(int sid);
    return installs.exists(sid) && installs[sid].handback == null && installs[sid].stop_kind < 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus

  task tick_session(int sid);
    mz_tick hit;
    if (no_ticks.exists(sid) || !live(sid)) return;
    hit = make_tick(instr_of(sid), longint'(prng.range(1000)), 1'b1, longint'(prng.range(500)));
    feed_lock.get();
    hit.feed_time = 32'(mz_now());
    env.feed.send(hit);
    feed_lock.put();
    ticks_sent++;
    round_ticks++;
    foreach (triggers[i]) begin
      if (triggers[i].sid != sid || !triggers[i].armed) continue;
      triggers[i].deadlines.push_back(hit.last_beat_cycle + HitBound);
      triggers[i].fires_used++;
      hits_expected++;
    end
  endtask

  task tick_stream(int count, int gap_max);
    for (int i = 0; i < count; i++) begin
      int sid = prng.range(sessions - 1);
      tick_session(sid);
      env.wait_cycles(prng.range(gap_max));
    end
  endtask

  task host_message(int sid, int segments);
    mz_meeting_command item;
    mz_bytes_t data;
    int len = installs[sid].cfg.mss * segments - prng.range(installs[sid].cfg.mss - 1);
    int offset;
    if (installs[sid].tls && len > 16384) len = 16384;
    offset = buffer_range(len);
    if (offset < 0 || !usable(sid)) return;
    for (int i = 0; i < len; i++) data.push_back(8'(prng.word()));
    write_buffer(offset, data);
    send_command({send_word(sid, offset, len, 1'b0, env.host.take_tag())}, $sformatf(
                 "HOST_SEND of %0d bytes on session %0d", len, sid), sid, len, 1'b1, item);
    host_sends++;
  endtask

  task raw_frame();
    mz_meeting_command item;
    mz_bytes_t frame;
    int len = prng.range(200, 60);
    int offset = buffer_range(len);
    if (offset < 0) return;
    for (int i = 0; i < len; i++) frame.push_back(8'(prng.word()));
    for (int i = 0; i < 6; i++) frame[i] = 8'hff;
    frame[12] = 8'h08;
    frame[13] = 8'h06;
    write_buffer(offset, frame);
    raw_expected.push_back(frame);
    send_command({send_word(0, offset, len, 1'b1, env.host.take_tag())}, $sformatf(
                 "RAW_SEND of %0d bytes", len), -1, len, 1'b1, item);
    raw_sends++;
  endtask

  // Duplicate ACKs of a session's snd_una while its message is on the way, so that the third
  // resends the segment at snd_una; with read_error the resend read is answered with SLVERR
  task dup_ack_run(int sid, bit read_error, int segments);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] acked = peer.rcv_nxt;
    env.peer.suspend_acks(sid, 1'b1);
    host_message(sid, segments);
    // One segment unacknowledged is enough: a small build holds the next one back for want of
    // descriptors
    for (int i = 0; i < 4000 && peer.rcv_nxt == acked; i++) env.wait_cycles(1);
    if (peer.rcv_nxt == acked) begin
      env.peer.suspend_acks(sid, 1'b0);
      env.peer.send_ack(peer);
      return;
    end
    partial_ack(sid, acked);
    partial_ack(sid, acked);
    if (read_error) env.ddr.read_errors_pending = 1;
    partial_ack(sid, acked);
    dup_runs++;
    env.wait_cycles(prng.range(600, 300));
    env.peer.suspend_acks(sid, 1'b0);
    env.peer.send_ack(peer);
  endtask

  // Stop a session in one of the ways of the guide's Handback
  task stop_session(int sid, stop_e kind);
    mz_meeting_install inst = installs[sid];
    logic [15:0] tag;
    mz_meeting_command item;
    // Ticks of the session stop before its stop can begin, so that each tick is a hit
    no_ticks[sid] = 1'b1;
    stops[kind]++;
    case (kind)
      STOP_RST: begin
        int index = env.mac_rx.queued;
        inst.stop_kind = STOP_RST;
        env.peer.suspend_acks(sid, 1'b1);
        env.peer.send_rst(sid);
        for (int i = 0; i < 4000 && inst.stop_cycle < 0; i++) begin
          env.wait_cycles(1);
          inst.stop_cycle = rx_end_cycle(index);
        end
        // Fires of other sessions while the stop drops the session's frames
        fork
          begin
            env.wait_cycles(prng.range(30));
            for (int i = 0; i < 20; i++) begin
              int other = prng.range(sessions - 1);
              if (other != sid) tick_session(other);
              env.wait_cycles(prng.range(4));
            end
          end
        join_none
      end
      STOP_FIN: begin
        inst.stop_kind = STOP_FIN;
        env.peer.send_fin(sid);
      end
      STOP_HOST: begin
        inst.stop_kind = STOP_HOST;
        handback(sid, tag);
        item = new(tag, $sformatf("SESS_HANDBACK of session %0d", sid), sid, 0, 1'b0);
        commands.push_back(item);
      end
      STOP_DDR_WRITE: begin
        int errors = env.ddr.errors_sent;
        inst.stop_kind = STOP_DDR_WRITE;
        env.ddr.error_addr_lo = inst.cfg.ring_base;
        env.ddr.error_addr_hi = inst.cfg.ring_base + (40'd1 << inst.cfg.ring_log2);
        env.ddr.error_range_on = 1'b1;
        host_message(sid, prng.range(3, 1));
        for (int i = 0; i < 20000 && env.ddr.errors_sent == errors; i++) env.wait_cycles(1);
        env.ddr.error_range_on = 1'b0;
        if (env.ddr.errors_sent == errors) begin
          inst.stop_kind = -1;
          no_ticks.delete(sid);
          stop_misses++;
        end
      end
      default: begin
        int errors = env.ddr.errors_sent;
        inst.stop_kind = STOP_DDR_READ;
        dup_ack_run(sid, 1'b1, prng.range(4, 3));
        env.wait_cycles(400);
        env.ddr.read_errors_pending = 0;
        if (env.ddr.errors_sent == errors) begin
          inst.stop_kind = -1;
          no_ticks.delete(sid);
          stop_misses++;
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------------------
  // Round checks

  // Handback against the wire and the completions of the session's sends
  task check_handback(int sid);
    mz_meeting_install inst = installs[sid];
    int reasons[5] = '{1, 2, 0, 5, 5};
    int cut = 0;
    int partial;
    int reason;
    logic [31:0] snd_nxt;
    logic [31:0] snd_una;
    logic [31:0] rcv_nxt;
    if (inst.handback == null) return;
    reason  = int'(inst.handback.beats[0][27:24]);
    snd_nxt = inst.handback.beats[0][63:32];
    snd_una = inst.handback.beats[0][95:64];
    rcv_nxt = inst.handback.beats[0][127:96];
    partial = int'(inst.handback.beats[1][111:96]);
    check(reason == reasons[inst.stop_kind], $sformatf(
          "session %0d: HANDBACK reason %0d after a stop of kind %0d", sid, reason, inst.stop_kind
          ));
    // Interface guide, Handback: snd_nxt ends at the bytes of committed frames
    check(snd_nxt == inst.seq_end, $sformatf(
          "session %0d: HANDBACK snd_nxt 0x%08x, the wire committed up to 0x%08x",
          sid,
          snd_nxt,
          inst.seq_end
          ));
    check($signed(snd_nxt - snd_una) >= 0 && $signed(snd_una - inst.first_seq) >= 0, $sformatf(
          "session %0d: HANDBACK snd_una 0x%08x between 0x%08x and snd_nxt",
          sid,
          snd_una,
          inst.first_seq
          ));
    check(rcv_nxt == env.peer.by_sid(sid).snd_nxt - ((inst.stop_kind == STOP_FIN) ? 1 : 0),
          $sformatf("session %0d: HANDBACK rcv_nxt 0x%08x", sid, rcv_nxt));
    // Sends of the session: OK with len, or HANDED_BACK with the bytes sent of the cut one
    foreach (commands[i]) begin
      mz_meeting_command item = commands[i];
      logic [7:0] status;
      int detail;
      if (!item.is_send || item.sid != sid || item.done == null || item.issued < inst.since ||
          item.done.beats.size() == 0)
        continue;
      item.judged = 1'b1;
      status = item.done.beats[0][47:40];
      detail = int'(item.done.beats[0][79:64]);
      if (status == mz_pkg::ST_OK)
        check(detail == item.len, $sformatf("%s: detail %0d", item.what, detail));
      else if (status == mz_pkg::ST_HANDED_BACK) begin
        if (detail > 0) cut++;
        check(
            detail == 0 || detail == partial, $sformatf(
            "%s: HANDED_BACK with %0d bytes, HANDBACK partial_bytes %0d", item.what, detail, partial
            ));
      end else check(1'b0, $sformatf("%s completed with 0x%02x", item.what, status));
    end
    check(cut <= 1, $sformatf("session %0d: %0d sends cut with bytes sent", sid, cut));
  endtask

  // Interface guide, Handback: HANDBACK for RST within ceil(mss / 8) + 64 cycles of the
  // latest of the RST, the session's last frame and its last ring write response and resend
  // read, when the port carries no other frame meanwhile
  function void check_handback_time(int sid);
    mz_meeting_install inst = installs[sid];
    longint reference;
    longint limit;
    longint window = inst.cfg.ring_log2;
    if (inst.stop_kind != STOP_RST || inst.handback == null || inst.stop_cycle < 0) return;
    reference = inst.stop_cycle;
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      mz_meeting_install owner = install_of_frame(frame, mz_parse_frame(frame.data));
      if (frame.last_beat_cycle < inst.stop_cycle || frame.first_valid_cycle > inst.handback.cycle)
        continue;
      // The bound covers an idle port only
      if (owner != inst) return;
      if (frame.last_beat_cycle > reference) reference = frame.last_beat_cycle;
    end
    foreach (env.ddr.write_log[i]) begin
      mz_ddr_burst burst = env.ddr.write_log[i];
      if (burst.addr < inst.cfg.ring_base || burst.addr >= inst.cfg.ring_base + (longint'(1) << window))
        continue;
      if (burst.request_cycle < inst.handback.cycle && burst.done_cycle > reference)
        reference = burst.done_cycle;
    end
    foreach (env.ddr.read_log[i]) begin
      mz_ddr_burst burst = env.ddr.read_log[i];
      if (burst.addr < inst.cfg.ring_base || burst.addr >= inst.cfg.ring_base + (longint'(1) << window))
        continue;
      if (burst.request_cycle < inst.handback.cycle && burst.done_cycle > reference)
        reference = burst.done_cycle;
    end
    limit = reference + (inst.cfg.mss + 7) / 8 + HandbackSlack;
    check(inst.handback.cycle <= limit, $sformatf(
          "session %0d: HANDBACK at cycle %0d, RST at %0d, limit %0d",
          sid,
          inst.handback.cycle,
          inst.stop_cycle,
          limit
          ));
    if (!handback_margin_seen || limit - inst.handback.cycle < worst_handback_margin)
      worst_handback_margin = limit - inst.handback.cycle;
    handback_margin_seen = 1'b1;
  endfunction

  // Wait until the port and the event stream have been quiet for a while
  task wait_quiet(int cycles = 300);
    int quiet = 0;
    for (int i = 0; i < 100000 && quiet < cycles; i++) begin
      env.wait_cycles(1);
      if (env.mac_tx.vif.tvalid || env.host.evt.tvalid || env.mac_rx.backlog() > 0) quiet = 0;
      else quiet++;
    end
    check(quiet >= cycles, "the engine goes quiet");
  endtask

  // On an idle engine, one tick on a session's header trigger reaches the wire within the
  // tick-to-wire limit, and a second hit of the tick on the session follows within 3 cycles
  task idle_tick(string when, bit required = 1'b1);
    int sid = -1;
    int start = prng.range(sessions - 1);
    int hits = 0;
    mz_tick hit;
    int frames_before = env.mac_tx.history.size();
    for (int i = 0; i < sessions && sid < 0; i++) begin
      int candidate = (start + i) % sessions;
      foreach (triggers[j])
      if (triggers[j].sid == candidate && triggers[j].armed && triggers[j].spec == mz_pkg::SPEC_HEADER
          && live(
              candidate
          ))
        sid = candidate;
    end
    if (sid < 0) begin
      check(!required, $sformatf("%s: a live session with a header trigger for the idle tick", when
            ));
      return;
    end
    foreach (triggers[j]) if (triggers[j].sid == sid && triggers[j].armed) hits++;
    no_ticks.delete(sid);
    env.mac_tx.stall_percent = 0;
    env.wait_cycles(50);
    tick_session(sid);
    hit = env.feed.history[$];
    for (int i = 0; i < 2000 && env.mac_tx.history.size() < frames_before + hits; i++)
      env.wait_cycles(1);
    if (env.mac_tx.history.size() < frames_before + 1) begin
      check(1'b0, $sformatf(
            "%s: the tick at cycle %0d on session %0d sent no frame in 2,000 cycles",
            when,
            hit.last_beat_cycle,
            sid
            ));
      return;
    end
    begin
      mz_frame first = env.mac_tx.history[frames_before];
      longint  latency = first.first_valid_cycle - hit.last_beat_cycle;
      if (latency > worst_tick) worst_tick = latency;
      check(latency <= TickToWire, $sformatf(
            "%s: tick on session %0d (%s) reached the wire %0d cycles after its last beat at %0d, limit %0d",
            when,
            sid,
            installs[sid].tls ? "TLS" : "plain",
            latency,
            hit.last_beat_cycle,
            TickToWire
            ));
      if (hits > 1 && env.mac_tx.history.size() > frames_before + 1) begin
        mz_frame second = env.mac_tx.history[frames_before+1];
        check(second.first_valid_cycle - first.last_beat_cycle <= SecondFire, $sformatf(
              "%s: second fire of the tick on session %0d started %0d cycles after the first frame's last beat at %0d, limit %0d",
              when,
              sid,
              second.first_valid_cycle - first.last_beat_cycle,
              first.last_beat_cycle,
              SecondFire
              ));
      end else if (hits > 1)
        check(1'b0, $sformatf("%s: second fire of the tick on session %0d never started", when, sid
              ));
    end
  endtask

  // On an idle engine, payload past rcv_nxt is answered by a duplicate ACK within 200 cycles
  task idle_dup_ack(string when);
    int sid = -1;
    int start = prng.range(sessions - 1);
    int index;
    int frames_before;
    longint arrived = -1;
    mz_bytes_t data;
    mz_peer_session peer;
    for (int i = 0; i < sessions && sid < 0; i++)
      if (live((start + i) % sessions)) sid = (start + i) % sessions;
    if (sid < 0) return;
    peer = env.peer.by_sid(sid);
    for (int i = 0; i < 16; i++) data.push_back(8'(i));
    frames_before = env.mac_tx.history.size();
    index = env.mac_rx.queued;
    env.peer.send_data_at(sid, peer.snd_nxt + 32'd1000, data);
    for (int i = 0; i < 2000 && arrived < 0; i++) begin
      env.wait_cycles(1);
      arrived = rx_end_cycle(index);
    end
    for (int i = 0; i < 400 && env.mac_tx.history.size() == frames_before; i++) env.wait_cycles(1);
    if (env.mac_tx.history.size() == frames_before) begin
      check(1'b0, $sformatf("%s: no duplicate ACK of session %0d", when, sid));
      return;
    end
    check(env.mac_tx.history[frames_before].first_valid_cycle - arrived <= DupAckIdle, $sformatf(
          "%s: duplicate ACK of session %0d %0d cycles after the segment's last beat at %0d, limit %0d",
          when,
          sid,
          env.mac_tx.history[frames_before].first_valid_cycle - arrived,
          arrived,
          DupAckIdle
          ));
  endtask

  // Wait for every outcome and completion of the round, within the round's bound
  task settle(int round, longint bound);
    longint start = mz_now();
    bit open = 1'b1;
    while (open && mz_now() - start < bound) begin
      env.wait_cycles(20);
      open = 1'b0;
      foreach (commands[i]) take_done(commands[i]);
      foreach (commands[i]) if (commands[i].done == null) open = 1'b1;
      foreach (triggers[i]) if (triggers[i].outcomes < triggers[i].deadlines.size()) open = 1'b1;
      foreach (installs[sid])
      if (installs[sid].stop_kind >= 0 && installs[sid].handback == null) open = 1'b1;
    end
    foreach (commands[i])
      if (commands[i].done == null) begin
        check(1'b0, $sformatf(
              "round %0d: %s issued at cycle %0d not complete %0d cycles after the traffic",
              round,
              commands[i].what,
              commands[i].issued,
              bound
              ));
        // Count it once
        commands[i].done = new();
      end
    foreach (installs[sid])
      if (installs[sid].stop_kind >= 0 && installs[sid].handback == null)
        check(1'b0, $sformatf(
              "round %0d: no HANDBACK of session %0d after its stop of kind %0d",
              round,
              sid,
              installs[sid].stop_kind
              ));
  endtask

  // One round: sends, raw frames, ticks, duplicate ACKs and stops with tight random timing
  task round_traffic(int round, bit calm);
    int victims[$];
    stop_e kinds[$];
    int dup_sid = -1;
    int bytes = 0;
    longint bound;
    bit ddr_used = 1'b0;
    round_ticks = 0;
    send_next = send_base;
    // Half the rounds with the MAC taking every beat
    env.mac_tx.stall_percent = prng.range(1) ? 0 : prng.range(40);
    no_ticks.delete();
    if (!calm) begin
      int count = prng.range(formal ? 2 : 3, 1);
      for (int i = 0; i < count; i++) begin
        int sid = prng.range(sessions - 1);
        // RST in two of five stops, because it drops frames at once
        int pick = prng.range(9);
        stop_e kind = (pick < 4) ? STOP_RST : stop_e'((pick - 4) % 4 + 1);
        // One DDR error a round, because the DDR model's error settings are shared
        if (kind inside {STOP_DDR_WRITE, STOP_DDR_READ}) begin
          if (ddr_used) kind = STOP_RST;
          ddr_used = 1'b1;
        end
        if (!(sid inside {victims}) && live(sid)) begin
          victims.push_back(sid);
          kinds.push_back(kind);
        end
      end
      // A read error would meet the resend reads of the duplicate ACKs too
      if (prng.range(2) != 0 && !(STOP_DDR_READ inside {kinds})) begin
        dup_sid = prng.range(sessions - 1);
        if (dup_sid inside {victims}) dup_sid = -1;
      end
    end
    progress($sformatf(
             "round %0d: %s, MAC stalls %0d%%, stops on sessions %p of kinds %p, duplicate ACKs on session %0d",
             round,
             calm ? "calm" : "stops",
             env.mac_tx.stall_percent,
             victims,
             kinds,
             dup_sid
             ));
    fork
      // Host messages of several segments
      begin
        int count = prng.range(formal ? 3 : 8, 2);
        for (int i = 0; i < count; i++) begin
          int sid = prng.range(sessions - 1);
          if (sid != dup_sid && live(sid)) host_message(sid, prng.range(formal ? 3 : 5, 2));
          env.wait_cycles(prng.range(60));
        end
      end
      // Raw frames
      begin
        int count = prng.range(2);
        for (int i = 0; i < count; i++) begin
          env.wait_cycles(prng.range(200));
          raw_frame();
        end
      end
      // Ticks with gaps of 2 to 40 cycles
      begin
        env.wait_cycles(prng.range(30));
        tick_stream(prng.range(48, 16), 30);
      end
      // Resends by duplicate ACKs
      if (dup_sid >= 0 && live(dup_sid)) begin
        env.wait_cycles(prng.range(100));
        dup_ack_run(dup_sid, 1'b0, prng.range(formal ? 3 : 5, 3));
      end
      // Stops landing while jobs wait
      begin
        foreach (victims[i]) begin
          automatic int sid = victims[i];
          automatic stop_e kind = kinds[i];
          // Half the stops land as the message is dispatched
          automatic int delay = prng.range(1) ? prng.range(60) : prng.range(300, 10);
          fork
            begin
              // Most stops meet a message of the session just issued
              if (kind != STOP_DDR_WRITE && kind != STOP_DDR_READ && prng.range(3) != 0)
                host_message(sid, prng.range(formal ? 3 : 5, 2));
              env.wait_cycles(delay);
              stop_session(sid, kind);
            end
          join_none
        end
        wait fork;
      end
    join
    // Bound of the round: the line time of every byte queued, doubled for MAC stalls and
    // doubled again as margin, plus the fire wait limit, a resend read and the HANDBACK drains
    foreach (commands[i]) if (commands[i].done == null) bytes += commands[i].len + 100;
    bytes += 400 * round_ticks;
    bound = longint'(bytes) * 23 / 125 * 4 + FireWaitLimit + 8000;
    settle(round, bound);
    foreach (victims[i]) begin
      check_handback(victims[i]);
      check_handback_time(victims[i]);
    end
    // Sends of sessions that kept running, and raw frames, complete OK with their length
    foreach (commands[i]) begin
      mz_meeting_command item = commands[i];
      if (!item.is_send || item.judged || item.done == null || item.done.beats.size() == 0)
        continue;
      item.judged = 1'b1;
      check(
          item.done.beats[0][47:40] == mz_pkg::ST_OK && int'(item.done.beats[0][79:64]) == item.len,
          $sformatf(
          "%s completed with 0x%02x and detail %0d",
          item.what,
          item.done.beats[0][47:40],
          item.done.beats[0][79:64]
          ));
    end
    // Let every held ACK go
    foreach (installs[sid])
      if (live(sid)) begin
        env.peer.suspend_acks(sid, 1'b0);
        env.peer.send_ack(env.peer.by_sid(sid));
      end
    wait_quiet();
  endtask

  // Bring stopped sessions back and renew triggers that are running out of fires
  task restore(int round);
    for (int sid = 0; sid < sessions; sid++) begin
      if (!installs.exists(sid)) continue;
      if (installs[sid].stop_kind >= 0 || installs[sid].handback != null) begin
        if (installs[sid].stop_kind < 0 && installs[sid].handback != null)
          check(1'b0, $sformatf("round %0d: session %0d handed back without a stop", round, sid));
        foreach (triggers[i]) if (triggers[i].sid == sid) disarm_trigger(triggers[i]);
        bring_up(sid, prng.range(2));
      end else begin
        bit renew = 1'b0;
        foreach (triggers[i])
        if (triggers[i].sid == sid && triggers[i].fires_used > 200) renew = 1'b1;
        if (renew) begin
          foreach (triggers[i]) if (triggers[i].sid == sid) disarm_trigger(triggers[i]);
          foreach (triggers[i]) if (triggers[i].sid == sid) arm_trigger(triggers[i]);
        end
      end
    end
  endtask

  task body();
    string text;
    if (!$value$plusargs("SESSIONS=%d", sessions))
      sessions = prng.range((mz_pkg::CfgSessions < 8) ? mz_pkg::CfgSessions : 8, 3);
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
    calm_rounds = 2;
    send_base   = TemplateMax * sessions;
    progress($sformatf(
             "%0d sessions, %0d calm rounds against the model, %0d rounds with stops",
             sessions,
             calm_rounds,
             rounds
             ));
    // Ticks and DDR bursts in the log, to reduce a failure
    if ($test$plusargs("TRACE")) begin
      env.feed.verbose = 1'b1;
      env.ddr.verbose  = 1'b1;
    end
    // Hits met by ACKs and window changes are decided by the wire within the guide's bounds
    env.model.open_outcomes = 1'b1;
    write_reg(12'h048, 32'(FireWaitLimit));
    make_triggers();
    fork
      monitor();
    join_none
    monitor_on = 1'b1;
    for (int sid = 0; sid < sessions; sid++) bring_up(sid, (sid == 0) ? 0 : prng.range(2));

    // Calm rounds, every frame and event compared with the reference model
    for (int round = 0; round < calm_rounds; round++) begin
      round_traffic(round, 1'b1);
      idle_tick($sformatf("calm round %0d", round));
      wait_quiet();
    end
    env.scoreboard.flush();
    env.scoreboard.final_check();
    check(env.scoreboard.mismatches == 0, "the calm rounds match the reference model");
    // Stops and DDR errors lie outside the model, so the rest is checked by the guide's
    // rules alone
    env.model_on = 1'b0;
    env.model_ticks = 1'b0;

    for (int round = calm_rounds; round < calm_rounds + rounds; round++) begin
      round_traffic(round, 1'b0);
      // Every session with a header trigger may have stopped in the round
      idle_tick($sformatf("round %0d", round), 1'b0);
      wait_quiet();
      idle_dup_ack($sformatf("round %0d", round));
      wait_quiet();
      restore(round);
      wait_quiet();
      idle_tick($sformatf("round %0d after the restore", round));
      wait_quiet();
      // A failed round leaves the engine in a state the later rounds cannot judge
      if (failures > 0) begin
        progress($sformatf("stopping after round %0d, which failed", round));
        break;
      end
    end
    monitor_on = 1'b0;
    env.wait_cycles(2);
    monitor_on = 1'b1;
    env.wait_cycles(2);

    progress($sformatf(
             "%0d ticks, %0d hits, %0d host sends, %0d raw frames (%0d seen), %0d duplicate-ACK runs, %0d resends",
             ticks_sent,
             hits_expected,
             host_sends,
             raw_sends,
             raw_seen,
             dup_runs,
             resend_frames
             ));
    progress($sformatf(
             "stops: %0d RST, %0d FIN, %0d SESS_HANDBACK, %0d DDR write errors, %0d DDR read errors, %0d missed",
             stops[STOP_RST],
             stops[STOP_FIN],
             stops[STOP_HOST],
             stops[STOP_DDR_WRITE],
             stops[STOP_DDR_READ],
             stop_misses
             ));
    progress($sformatf(
             "%0d FIRED, %0d REFUSED (%0d SESSION, %0d STALE), %0d aborted frames, %0d RX_RAW",
             count_events(
                 mz_pkg::EVT_FIRED
             ),
             count_events(
                 mz_pkg::EVT_REFUSED
             ),
             session_refusals,
             stale_seen,
             aborted_seen,
             raw_events
             ));
    check(raw_expected.size() == 0, $sformatf("%0d raw frames never sent", raw_expected.size()));
    $display("FIGURE meeting_idle_tick_to_wire %0d cycles limit %0d", worst_tick, TickToWire);
    if (handback_margin_seen)
      $display("FIGURE meeting_rst_handback_margin %0d cycles limit >=0", worst_handback_margin);
  endtask
endclass
