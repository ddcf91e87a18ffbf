// Transaction-level reference model

// HOST_SEND message, queued until it starts, then sent in segments
class mz_model_message;
  logic            [127:0] word;
  int                      sid;
  mz_bytes_t               data;
  bit                      started;
  logic            [ 31:0] seq;
  longint unsigned         rec_seq;
  int                      wire_len;
  // Payload bytes of its frames that left whole
  int                      sent;
  longint                  written_cycle;
  // The engine was idle when the command was written, so the start rule's decision comes a
  // fixed time after its last beat (the guide, Host sends and raw frames)
  bit                      idle_start;
  longint                  accepted_cycle;
  // Hits seen by the start rule up to this cycle go ahead of the message
  longint                  hold_until;
endclass

// Fire that passed the checks at the hit and waits for its place against a queued message
class mz_model_fire;
  int            trg;
  int            sid;
  int            tmpl;
  mz_pkg::spec_e spec;
  int unsigned   generation;
  mz_tick        tick;
  // Outcome left to the wire, with the outcomes allowed at the hit (bit 0 a whole frame,
  // bit reason + 1 a refusal)
  bit            open;
  int            hit_outcomes;
  // Place of the hit among every hit the model has seen
  int            order;
endclass

// Frame the model expects on MAC TX
class mz_expect_frame;
  typedef enum {
    KIND_FIRE,
    KIND_HOST,
    KIND_RAW
  } kind_e;

  kind_e                  kind;
  int                     sid;
  int                     trg;
  mz_model_message        message;
  logic            [31:0] seq;
  mz_bytes_t              data;
  // Bytes the comparison skips, one flag a byte
  bit                     skip           [$];
  // The frame must end with the abort flag at or before this byte count
  bit                     abort;
  int                     abort_by_bytes;
  // A refusal whose frame may not have started; dropped when the session's next frame is whole
  bit                     optional;
  int                     ip_offset;
  int                     tcp_offset;
  int                     payload_offset;
  bit                     ts_on;
  logic            [31:0] ts_offset;
  // Recipe of a fire payload whose time fields are filled at comparison
  bit                     timed;
  mz_fire_recipe          recipe;
  // Fire of a whole fire frame, so that a later disable can take the prediction back
  mz_model_fire           fire;
  longint                 earliest_cycle;
  string                  context_text;

  function void skip_range(int first, int count);
    while (skip.size() < data.size()) skip.push_back(1'b0);
    for (int i = first; i < first + count && i < skip.size(); i++) skip[i] = 1'b1;
  endfunction
endclass

// Event the model expects, with a mask of bits to compare
class mz_expect_event;
  mz_pkg::evt_type_e etype;
  logic [127:0] beats[$];
  logic [127:0] care[$];
  mz_bytes_t payload;
  int key;
  // Trigger whose outstanding fire this event reports
  int report_trg;
  // Refusal reasons allowed, one bit each at reason + 1, or -1 for the one in beats
  int reason_set;
  string context_text;

  function new();
    report_trg = -1;
    reason_set = -1;
  endfunction
endclass

// Values a session field took, with the cycle each was set
class mz_value_history;
  logic [31:0] values[$];
  longint cycles[$];

  function void set(logic [31:0] value);
    if (values.size() > 0 && values[$] == value) return;
    values.push_back(value);
    cycles.push_back(mz_now());
    if (values.size() > 64) begin
      void'(values.pop_front());
      void'(cycles.pop_front());
    end
  endfunction

  // Largest value, as a distance from a base, current at some point from a cycle on
  function logic [31:0] widest_since(logic [31:0] base, longint first);
    logic [31:0] widest = '0;
    foreach (values[i]) begin
      longint ended = (i + 1 < values.size()) ? cycles[i+1] : mz_now();
      if (ended >= first && values[i] - base > widest) widest = values[i] - base;
    end
    return widest;
  endfunction

  // Every value current at some point between two cycles
  function void during(longint first, longint last, ref logic [31:0] found[$]);
    foreach (values[i]) begin
      longint ended = (i + 1 < values.size()) ? cycles[i+1] : last;
      if (cycles[i] <= last && ended >= first) found.push_back(values[i]);
    end
  endfunction

  // Cycle of the last change, or -1
  function longint changed();
    return (cycles.size() > 0) ? cycles[$] : -1;
  endfunction

  // The value was current at some point between two cycles
  function bit held(logic [31:0] value, longint first, longint last);
    foreach (values[i]) begin
      longint ended = (i + 1 < values.size()) ? cycles[i+1] : last;
      if (values[i] == value && cycles[i] <= last && ended >= first) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass

class mz_model_patch;
  int                  offset;
  int                  width;
  mz_pkg::patch_kind_e kind;
  int                  arg;
endclass

// Everything a fire payload depends on besides the time of day
class mz_fire_recipe;
  mz_bytes_t               body;
  mz_model_patch           patches [              $];
  longint unsigned         counters[mz_pkg::AppCtrs];
  mz_tick                  tick;
  mz_pkg::mode_e           mode;
  logic            [255:0] key;
  logic            [ 95:0] iv;
  longint unsigned         rec_seq;
endclass

// Descriptor of an acknowledged segment: when the model counted the segment committed, when
// the ACK came, and the tick from which the free is seen at the latest, before the delay
// that other sessions' frees add
class mz_freed_descriptor;
  logic   [31:0] segment_end;
  longint        committed;
  longint        acked;
  longint        seen_base;
endclass

class mz_model_session;
  bit                      installed;
  bit                      handed_back;
  int unsigned             generation;
  mz_pkg::mode_e           mode;
  bit                      vlan_on;
  logic            [ 15:0] vlan_tci;
  bit                      ts_on;
  int                      mss;
  int                      peer_wscale;
  int                      own_wscale;
  int                      cwnd_floor;
  int                      rate_burst;
  int                      rate_period;
  logic            [ 47:0] dst_mac;
  logic            [ 47:0] src_mac;
  logic            [ 31:0] ts_recent;
  logic            [ 31:0] src_ip;
  logic            [ 31:0] dst_ip;
  logic            [ 15:0] src_port;
  logic            [ 15:0] dst_port;
  logic            [ 31:0] snd_nxt;
  logic            [ 31:0] snd_una;
  logic            [ 31:0] rcv_nxt;
  logic            [ 15:0] peer_wnd;
  logic            [ 15:0] rcv_wnd;
  longint unsigned         rec_seq;
  logic            [255:0] key;
  logic            [ 95:0] iv;
  logic            [ 31:0] ts_offset;
  logic            [ 39:0] ring_base;
  int                      ring_log2;
  logic            [  7:0] ttl;
  logic            [  7:0] tos;
  logic            [ 15:0] ip_id;
  longint unsigned         counters    [mz_pkg::AppCtrs];
  longint                  cwnd;
  // NewReno state: slow-start threshold, bytes counted in congestion avoidance, duplicate
  // ACKs in a row, and the recovery point while in recovery
  longint                  ssthresh;
  longint                  acked_bytes;
  int                      dup_acks;
  bit                      in_recovery;
  logic            [ 31:0] recover;
  // Ends of unacknowledged segments, oldest first
  logic            [ 31:0] segment_ends[              $];
  // Descriptors that an ACK has freed in the model but that the engine had not yet seen at
  // a fire's check, as the wire showed it to the test
  int                      desc_unseen;
  // Start of the oldest segment not wholly acknowledged, where ring space ends
  logic            [ 31:0] ring_tail;
  int                      rate_tokens;
  longint                  rate_cycle;
endclass

class mz_model_template;
  bit            loaded;
  int            sid;
  int            len;
  mz_bytes_t     body;
  mz_model_patch patches[$];
  // Armed triggers plus reserved fires not yet reported
  int            users;
endclass

class mz_model_trigger;
  bit                   armed;
  logic          [31:0] instr;
  bit                   side;
  mz_pkg::cond_e        cond;
  longint               price;
  int                   tmpl;
  int                   sid;
  int unsigned          generation;
  int                   fires;
  mz_pkg::spec_e        spec;
  logic          [23:0] stamp;
  // Place: CAM entry, or bank, bucket and way
  bit                   in_cam;
  int                   bank;
  int                   bucket;
  int                   way;
  // Reserved fires not yet reported
  int                   outstanding;
endclass

class mz_ref_model;
  localparam int Buckets = mz_pkg::CfgBankBuckets;
  localparam int Ways = mz_pkg::CfgWays;
  localparam int CamEntries = mz_pkg::CfgCamEntries;
  localparam int Sessions = mz_pkg::CfgSessions;
  localparam int Templates = mz_pkg::CfgTemplates;
  localparam int Triggers = mz_pkg::CfgTriggers;
  localparam int HostQueue = 4;
  // Descriptors of a session kept for frames issued and not yet committed (the interface
  // guide, Retransmission), so a fire passes its check with at most 29 of 32 in use
  localparam int DescReserve = 3;
  localparam int DescForCheck = mz_pkg::CfgDescPerSession - DescReserve;

  mz_tb_env env;
  mz_model_session sessions[Sessions];
  mz_model_template templates[Templates];
  mz_model_trigger triggers[Triggers];
  int bank_table[2][Buckets][Ways];
  int cam_table[CamEntries];
  byte unsigned host_buffer[int];
  logic [23:0] next_stamp;

  // Registers
  bit enable;
  bit kill_all;
  logic [63:0] kill_mask;
  int tod_offset;
  int timer_tick;
  longint ts_shift;

  mz_expect_frame frames[$];
  mz_expect_event events[$];
  // Next IPv4 identification of each session on the wire
  logic [15:0] wire_ip_id[Sessions];
  // Acknowledgment and TSecr values over time, because a frame carries those of its build cycle
  mz_value_history rcv_nxt_history[Sessions];
  mz_value_history ts_recent_history[Sessions];
  // Right edge of the peer window, snd_una plus the scaled window, over time
  mz_value_history window_edge[Sessions];
  // cwnd over time
  mz_value_history cwnd_history[Sessions];
  // Cycle in which each segment, by its end, was wholly acknowledged
  longint acked_at[Sessions][logic [31:0]];
  // Cycle from which the model counts each unacknowledged segment, by its end, as committed:
  // a fire's event, or the end of a host segment on the wire. The engine commits it no later.
  longint committed_at[Sessions][logic [31:0]];
  // Segments acknowledged lately, oldest first, for the descriptor checks of open fires
  mz_freed_descriptor freed[Sessions][$];
  // Acknowledgment numbers that arrived before the model predicted the data they cover
  logic [31:0] early_ack[Sessions];
  bit early_ack_valid[Sessions];
  // Conditions a test sets up and tells the model about: fires wait behind a started
  // message longer than FIRE_WAIT_LIMIT, or the session's fire queue has this many places
  bit fire_stale[Sessions];
  int fire_queue_room[Sessions];
  // The kill switch of the session was set while its next fire frame was on the wire, and
  // the frame must end with the abort flag on this beat; -1 when not
  int late_kill_beat[Sessions];
  // Messages of each session not yet started, and started ones with bytes still to leave
  mz_model_message waiting[Sessions][$];
  mz_model_message sending[Sessions][$];
  // Fires that hit while a message of the session waited; the wire decides which went first
  mz_model_fire deferred[Sessions][$];
  // Fires held behind a started message that the peer window does not block; each reaches
  // the head of its session once the message has left
  mz_model_fire behind[Sessions][$];
  // A message that left against the start rule, for the scoreboard
  string start_violations[$];
  // Fires that waited for the wire to order them against a message, and how each ended
  int deferred_fires;
  int fires_before_message;
  int messages_before_fire;
  // A handback that cuts a started message waits for its event, because only the wire
  // tells how many bytes of the message left first; the reason, or -1
  int cut_reason[Sessions];
  // Last beat of the RST that cut it, or -1 when the test gives no time
  longint cut_cycle[Sessions];
  // Set from the stop of a handback until its event. The session is still installed while
  // it is being handed back, so its frames are not taken and do not go out as RX_RAW.
  bit stopping[Sessions];
  // The test has filled the event FIFO, so in-order payload of the session is dropped
  bit rx_no_room[Sessions];
  // The peer holds its window at this many bytes below one segment once a message has
  // started, acknowledging every piece, so later segments go in persist pieces; 0 when not
  int piece_limit[Sessions];
  // The test lets every drain move finish before each table command, so ARM places are
  // compared with CAM entries present too
  bit place_settled;
  // HOST_SEND tags of each session that have not completed
  int host_pending[Sessions][$];
  int predicted_fires;
  int predicted_refusals;
  bit verbose;

  // Fires whose outcome hangs on timing that the guide leaves open wait for the wire, which
  // must show an outcome the guide allows. Tests that tick among ACKs and register writes
  // turn this on.
  bit open_outcomes;
  int open_fires;
  int fire_wait_limit;
  // snd_una and ring_tail over time, for the head checks of open fires
  mz_value_history una_history[Sessions];
  mz_value_history tail_history[Sessions];
  // The session's kill as each register write was issued, and as it was answered
  mz_value_history kill_issued[Sessions];
  mz_value_history kill_answered[Sessions];
  // Reserved fires of each session not yet reported
  int pending_fires[Sessions];
  // Spans in which CTRL.enable was 0, from the answer of the write that cleared it to the
  // issue of the write that set it again; -1 while a span is open
  longint disabled_from[$];
  longint disabled_until[$];
  // Fires that reach the head of their session while CTRL.enable is 0 or being cleared. Each
  // waits for the enable, or is refused with STALE once its wait passes FIRE_WAIT_LIMIT.
  mz_model_fire disabled_held[Sessions][$];
  // Issue of the last write that cleared CTRL.enable, and the cycles from which it and the
  // write that set it again take effect; -1 while not known
  longint disable_issued;
  longint disable_effect;
  longint enable_effect;
  // Resent segments that left whole, as RESENDS counts them
  int resends_whole;
  // Hits counted in order, and the last hit of each session refused with QUEUE_FULL
  int hit_count;
  int queue_full_order[Sessions];
  // Outcomes and message starts against the guide, for the scoreboard
  string outcome_faults[$];

  // The ring space an ACK releases is seen by every tick whose last beat comes 8 or more
  // cycles after the ACK's last beat, with the window and the first descriptor it frees, and
  // each further descriptor 5 cycles after the one before it, one cycle later for each
  // descriptor a lower-numbered session frees meanwhile (the guide, Where requests meet).
  // The guide bounds the cwnd update of an ACK nowhere, so every cwnd the model still holds
  // counts.
  localparam int AckSeenCycles = 8;
  localparam int DescSeenStep = 5;
  // Lower-numbered sessions' frees counted against a free are those whose ACK came up to this
  // many cycles before its own, a whole cumulative ACK of descriptors and some margin
  localparam int DescSeenBack = AckSeenCycles + DescSeenStep * mz_pkg::CfgDescPerSession + 64;
  // Acknowledged segments kept per session for the descriptor checks
  localparam int FreedKept = 1024;
  // A kill whose write response comes 3 cycles before a beat ends the frame by that beat
  localparam int KillSeenCycles = 3;
  // A write of CTRL.enable takes effect in the second cycle after its write response
  localparam int EnableEffectCycles = 2;
  // A fire waits from its tick's last beat at the earliest and from its hit reaching the
  // session table (HitSeenCycles) at the latest. Once enabled, a held fire on an idle port
  // reaches the wire within the tick-to-wire limit.
  localparam int TickToWireCycles = 12;
  // On an idle engine a start is decided 11 cycles after the HOST_SEND's last beat, a hit is
  // seen by the start rule from the fourth cycle after its tick, and a fire's frame starts at
  // least 7 cycles after the fire is taken
  localparam int StartDecisionCycles = 11;
  localparam int HitSeenCycles = 4;
  localparam int TakeToBeatCycles = 7;
  // Fires held behind started messages: 4 of a session, or 6 of all
  localparam int HeldPerSession = 4;
  localparam int HeldInAll = 6;

  // PTP time the testbench drives, as the model sees it
  longint unsigned ptp_start_s;
  longint unsigned ptp_start_ns;
  longint period_ps;

  function new(mz_tb_env env);
    this.env = env;
    verbose = 1'b0;
    ptp_start_s = 64'd1700000000;
    ptp_start_ns = 64'd999000000;
    period_ps = 1739;
    open_outcomes = 1'b0;
    reset();
  endfunction

  function logic [79:0] ptp_at(longint cycle);
    longint unsigned total_ns = ptp_start_ns + longint'(cycle) * period_ps / 1000;
    logic [47:0] seconds = 48'(ptp_start_s + total_ns / 64'd1000000000);
    logic [31:0] nanoseconds = 32'(total_ns % 64'd1000000000);
    return {seconds, nanoseconds};
  endfunction

  // Every session, trigger and template is lost on reset
  function void reset();
    foreach (fire_stale[i]) begin
      fire_stale[i] = 1'b0;
      fire_queue_room[i] = -1;
      late_kill_beat[i] = -1;
      cut_reason[i] = -1;
      cut_cycle[i] = -1;
      stopping[i] = 1'b0;
      waiting[i].delete();
      sending[i].delete();
      deferred[i].delete();
      behind[i].delete();
      disabled_held[i].delete();
      rx_no_room[i]  = 1'b0;
      piece_limit[i] = 0;
      host_pending[i].delete();
    end
    foreach (rcv_nxt_history[i]) begin
      una_history[i]   = new();
      tail_history[i]  = new();
      kill_issued[i]   = new();
      kill_answered[i] = new();
      kill_issued[i].set(0);
      kill_answered[i].set(0);
      pending_fires[i] = 0;
      queue_full_order[i] = -1;
      rcv_nxt_history[i] = new();
      ts_recent_history[i] = new();
      window_edge[i] = new();
      cwnd_history[i] = new();
      early_ack_valid[i] = 1'b0;
    end
    foreach (sessions[i]) begin
      sessions[i] = new();
      sessions[i].installed = 1'b0;
      sessions[i].handed_back = 1'b0;
      sessions[i].generation = 0;
    end
    foreach (templates[i]) begin
      templates[i] = new();
      templates[i].loaded = 1'b0;
      templates[i].users = 0;
    end
    foreach (triggers[i]) begin
      triggers[i] = new();
      triggers[i].armed = 1'b0;
      triggers[i].outstanding = 0;
    end
    foreach (bank_table[bank, bucket, way]) bank_table[bank][bucket][way] = -1;
    foreach (cam_table[i]) cam_table[i] = -1;
    host_buffer.delete();
    next_stamp = '0;
    enable = 1'b0;
    kill_all = 1'b0;
    kill_mask = '0;
    tod_offset = 0;
    timer_tick = 575;
    ts_shift = 20;
    frames.delete();
    events.delete();
    predicted_fires = 0;
    hit_count = 0;
    predicted_refusals = 0;
    place_settled = 1'b0;
    start_violations.delete();
    outcome_faults.delete();
    open_fires = 0;
    fire_wait_limit = 2000;
    deferred_fires = 0;
    disabled_from.delete();
    disabled_until.delete();
    disable_issued = -1;
    disable_effect = -1;
    enable_effect = -1;
    resends_whole = 0;
    fires_before_message = 0;
    messages_before_fire = 0;
  endfunction

  function void note(string text);
    if (verbose) $display("[%0d] model: %s", mz_now(), text);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers and host buffer
  // ---------------------------------------------------------------------------

  function void buffer_write(int offset, mz_bytes_t bytes);
    foreach (bytes[i]) host_buffer[offset+i] = bytes[i];
  endfunction

  function mz_bytes_t buffer_read(int offset, int count);
    mz_bytes_t bytes;
    for (int i = 0; i < count; i++)
    bytes.push_back(host_buffer.exists(offset + i) ? host_buffer[offset+i] : 8'h00);
    return bytes;
  endfunction

  function void register_write(logic [11:0] addr, logic [31:0] data);
    case (addr)
      12'h008: begin
        if (enable && !data[0]) begin
          disable_issued = mz_now();
          disable_effect = -1;
          enable_effect  = -1;
          withdraw_fires();
        end
        enable   = data[0];
        kill_all = data[1];
        if (data[0] && disabled_until.size() > 0 && disabled_until[$] < 0)
          disabled_until[$] = mz_now();
      end
      12'h010: kill_mask[31:0] = data;
      12'h014: kill_mask[63:32] = data;
      12'h018: tod_offset = int'(data);
      12'h020: timer_tick = int'(data);
      12'h048: fire_wait_limit = int'(data);
      12'h050: ts_shift = (data < 12) ? 12 : (data > 40) ? 40 : longint'(data);
      default: ;
    endcase
    foreach (kill_issued[i]) kill_issued[i].set(32'(kill_all || kill_mask[i]));
  endfunction

  // The write's response has come back
  function void register_done(logic [11:0] addr, logic [31:0] data);
    if (addr == 12'h008 && !data[0] && !(disabled_until.size() > 0 && disabled_until[$] < 0)) begin
      disabled_from.push_back(mz_now());
      disabled_until.push_back(-1);
    end
    if (addr == 12'h008 && disable_issued >= 0) begin
      if (!data[0] && disable_effect < 0) disable_effect = mz_now() + EnableEffectCycles;
      if (data[0] && enable_effect < 0) begin
        enable_effect = mz_now() + EnableEffectCycles;
        settle_disabled();
      end
    end
    foreach (kill_answered[i]) kill_answered[i].set(32'(kill_all || kill_mask[i]));
  endfunction

  // ---------------------------------------------------------------------------
  // Expected events
  // ---------------------------------------------------------------------------

  function void expect_done(logic [127:0] head_word, logic [7:0] status, logic [63:0] detail,
                            logic [63:0] detail_care, string context_text);
    mz_expect_event item = new();
    logic [127:0] value = '0;
    logic [127:0] care = '0;
    value[7:0] = 8'h01;
    value[15:8] = 8'd1;
    value[31:16] = head_word[31:16];
    value[39:32] = head_word[7:0];
    value[47:40] = status;
    value[127:64] = detail;
    care[47:0] = '1;
    care[127:64] = detail_care;
    item.etype = mz_pkg::EVT_DONE;
    item.beats.push_back(value);
    item.care.push_back(care);
    item.key = int'(head_word[31:16]);
    item.context_text =
        $sformatf("%s (tag %0d, status 0x%02x)", context_text, head_word[31:16], status);
    events.push_back(item);
  endfunction

  function void expect_refused(int trg, int sid, int tmpl, int reason, string text);
    mz_expect_event item = new();
    logic [127:0] value = '0;
    logic [127:0] care = '0;
    value[7:0]   = 8'h03;
    value[15:8]  = 8'd1;
    value[21:16] = 6'(sid);
    value[35:24] = 12'(trg);
    value[39:36] = 4'(reason);
    value[52:44] = 9'(tmpl);
    care[21:0]   = '1;
    care[39:24]  = '1;
    care[52:44]  = '1;
    item.etype   = mz_pkg::EVT_REFUSED;
    item.beats.push_back(value);
    item.care.push_back(care);
    item.key = trg;
    item.report_trg = trg;
    item.context_text = $sformatf("REFUSED of trigger %0d reason %0d: %s", trg, reason, text);
    events.push_back(item);
    predicted_refusals++;
  endfunction

  function void expect_fired(int trg, int sid, int tmpl, longint unsigned rec, logic [31:0] seq,
                             int len, string text);
    mz_expect_event item = new();
    logic [127:0] head = '0;
    logic [127:0] tail = '0;
    logic [127:0] head_care = '0;
    logic [127:0] tail_care = '0;
    head[7:0] = 8'h02;
    head[15:8] = 8'd2;
    head[21:16] = 6'(sid);
    head[35:24] = 12'(trg);
    head[48:40] = 9'(tmpl);
    head[127:64] = rec;
    head_care[21:0] = '1;
    head_care[35:24] = '1;
    head_care[48:40] = '1;
    head_care[127:64] = '1;
    tail[111:80] = seq;
    tail[127:112] = 16'(len);
    // The scoreboard checks the time against the first beat
    tail_care[127:80] = '1;
    item.etype = mz_pkg::EVT_FIRED;
    item.beats = {head, tail};
    item.care = {head_care, tail_care};
    item.key = trg;
    item.report_trg = trg;
    item.context_text = $sformatf("FIRED of trigger %0d: %s", trg, text);
    events.push_back(item);
    predicted_fires++;
  endfunction

  function void expect_handback(int sid, int reason, int partial_bytes);
    mz_model_session session = sessions[sid];
    mz_expect_event item = new();
    logic [127:0] head = '0;
    logic [127:0] tail = '0;
    logic [127:0] head_care = '0;
    logic [127:0] tail_care = '0;
    while (waiting[sid].size() > 0) begin
      mz_model_message message = waiting[sid].pop_front();
      expect_done(message.word, 8'h0d, '0, '0, "HOST_SEND queued at handback");
    end
    head[7:0] = 8'h06;
    head[15:8] = 8'd2;
    head[21:16] = 6'(sid);
    head[27:24] = 4'(reason);
    head[63:32] = session.snd_nxt;
    head[95:64] = session.snd_una;
    head[127:96] = session.rcv_nxt;
    tail[63:0] = session.rec_seq;
    tail[95:64] = session.ts_recent;
    tail[111:96] = 16'(partial_bytes);
    tail[127:112] = session.peer_wnd;
    head_care[21:0] = '1;
    head_care[27:24] = '1;
    head_care[127:32] = '1;
    tail_care = '1;
    item.etype = mz_pkg::EVT_HANDBACK;
    item.beats = {head, tail};
    item.care = {head_care, tail_care};
    item.key = sid;
    item.context_text = $sformatf("HANDBACK of session %0d reason %0d", sid, reason);
    events.push_back(item);
    session.installed   = 1'b0;
    session.handed_back = 1'b1;
  endfunction

  // A reserved fire was reported on the event stream
  function void fire_reported(int trg);
    mz_model_trigger trigger = triggers[trg];
    if (trigger.outstanding > 0) begin
      trigger.outstanding--;
      templates[trigger.tmpl].users--;
      if (pending_fires[trigger.sid] > 0) pending_fires[trigger.sid]--;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  function void command(logic [127:0] words[$]);
    logic [7:0] opcode = words[0][7:0];
    int count = int'(words[0][15:8]);
    string text = $sformatf("command 0x%02x", opcode);
    // A later command keeps the engine from being idle for a waiting message
    engine_busy();
    case (opcode)
      8'h00: expect_done(words[0], (count == 1) ? 8'h00 : 8'h02, '0, '0, "NOP");
      8'h01: install(words);
      8'h02: handback_request(words);
      8'h03: template_load(words);
      8'h04, 8'h06: arm(words);
      8'h05: disarm(words);
      8'h07: host_send(words);
      8'h08: raw_send(words);
      8'h09: counter_set(words);
      default: expect_done(words[0], 8'h01, '0, '0, text);
    endcase
  endfunction

  function int live_triggers(int sid, int unsigned generation);
    int count = 0;
    foreach (triggers[i]) begin
      if ((triggers[i].armed || triggers[i].outstanding > 0) && triggers[i].sid == sid &&
          triggers[i].generation == generation)
        count++;
    end
    return count;
  endfunction

  function void install(logic [127:0] words[$]);
    int sid = int'(words[0][37:32]);
    int mode = int'(words[0][41:40]);
    int mss = int'(words[0][79:64]);
    int peer_wscale = int'(words[0][83:80]);
    int ring_log2 = int'(words[7][47:40]);
    logic [39:0] ring_base = words[7][39:0];
    mz_model_session session;
    int unsigned next_generation;
    if (words.size() != 8 || words[0][15:8] != 8) begin
      expect_done(words[0], 8'h02, '0, '0, "SESS_INSTALL");
      return;
    end
    if (sid >= Sessions || mode == 3 || mss == 0 || mss > 1460 || peer_wscale > 14 ||
        ring_log2 < 12 || ring_log2 > 30 || (ring_base & ((40'd1 << ring_log2) - 1)) != 0) begin
      expect_done(words[0], 8'h03, '0, '0, "SESS_INSTALL");
      return;
    end
    session = sessions[sid];
    if (session.installed) begin
      expect_done(words[0], 8'h0c, '0, '0, "SESS_INSTALL");
      return;
    end
    next_generation = (session.generation + 1) % 16;
    if (live_triggers(sid, next_generation) > 0) begin
      expect_done(words[0], 8'h07, '0, '0, "SESS_INSTALL");
      return;
    end
    session.installed = 1'b1;
    session.handed_back = 1'b0;
    session.generation = next_generation;
    session.mode = mz_pkg::mode_e'(mode);
    session.vlan_on = words[0][44];
    session.ts_on = words[0][45];
    session.vlan_tci = words[0][63:48];
    session.mss = mss;
    session.peer_wscale = peer_wscale;
    session.own_wscale = int'(words[0][87:84]);
    session.cwnd_floor = int'(words[0][95:88]);
    session.rate_burst = int'(words[0][111:96]);
    session.rate_period = int'(words[0][127:112]);
    session.rate_tokens = session.rate_burst;
    session.rate_cycle = mz_now();
    session.dst_mac = words[1][47:0];
    session.src_mac = words[1][95:48];
    session.ts_recent = words[1][127:96];
    session.src_ip = words[2][31:0];
    session.dst_ip = words[2][63:32];
    session.src_port = words[2][79:64];
    session.dst_port = words[2][95:80];
    session.snd_nxt = words[2][127:96];
    session.snd_una = words[2][127:96];
    session.ring_tail = words[2][127:96];
    una_history[sid] = new();
    tail_history[sid] = new();
    una_history[sid].set(words[2][127:96]);
    tail_history[sid].set(words[2][127:96]);
    session.rcv_nxt = words[3][31:0];
    rcv_nxt_history[sid] = new();
    ts_recent_history[sid] = new();
    rcv_nxt_history[sid].set(words[3][31:0]);
    ts_recent_history[sid].set(words[1][127:96]);
    early_ack_valid[sid] = 1'b0;
    session.peer_wnd = words[3][47:32];
    session.rcv_wnd = words[3][63:48];
    window_edge[sid] = new();
    window_edge[sid].set(words[2][127:96] + (32'(words[3][47:32]) << peer_wscale));
    session.rec_seq = words[3][127:64];
    session.key = {words[5], words[4]};
    session.iv = words[6][95:0];
    session.ts_offset = words[6][127:96];
    session.ring_base = ring_base;
    session.ring_log2 = ring_log2;
    session.ttl = words[7][55:48];
    session.tos = words[7][63:56];
    session.ip_id = words[7][79:64];
    wire_ip_id[sid] = words[7][79:64];
    session.cwnd = 10 * longint'(mss);
    cwnd_history[sid] = new();
    cwnd_history[sid].set(32'(session.cwnd));
    acked_at[sid].delete();
    committed_at[sid].delete();
    freed[sid].delete();
    session.ssthresh = longint'(1) << 40;
    session.acked_bytes = 0;
    session.dup_acks = 0;
    session.in_recovery = 1'b0;
    session.segment_ends.delete();
    host_pending[sid].delete();
    waiting[sid].delete();
    sending[sid].delete();
    deferred[sid].delete();
    cut_reason[sid] = -1;
    stopping[sid]   = 1'b0;
    rx_no_room[sid] = 1'b0;
    foreach (session.counters[i]) session.counters[i] = 0;
    note($sformatf("install session %0d generation %0d", sid, next_generation));
    expect_done(words[0], 8'h00, 64'(next_generation), 64'hf, "SESS_INSTALL");
  endfunction

  function void handback_request(logic [127:0] words[$]);
    int sid = int'(words[0][37:32]);
    if (words.size() != 1 || words[0][15:8] != 1) begin
      expect_done(words[0], 8'h02, '0, '0, "SESS_HANDBACK");
      return;
    end
    if (sid >= Sessions) begin
      expect_done(words[0], 8'h03, '0, '0, "SESS_HANDBACK");
      return;
    end
    if (!sessions[sid].installed) begin
      expect_done(words[0], 8'h04, '0, '0, "SESS_HANDBACK");
      return;
    end
    start_messages(sid);
    expect_handback(sid, 0, 0);
    expect_done(words[0], 8'h00, '0, '0, "SESS_HANDBACK");
  endfunction

  function bit patch_width_ok(int kind, int width);
    case (kind)
      0: return width >= 1 && width <= 8;
      1: return width >= 1 && width <= 20;
      2: return width == 6;
      3: return width == 3;
      4: return width >= 1 && width <= 8;
      default: return 1'b0;
    endcase
  endfunction

  function void template_load(logic [127:0] words[$]);
    int tmpl = int'(words[0][40:32]);
    int sid = int'(words[0][53:48]);
    int len = int'(words[0][72:64]);
    int npatch = int'(words[0][83:80]);
    int offset = int'(words[0][103:88]);
    int patch_words = (npatch + 3) / 4;
    bit bad_field = 1'b0;
    bit bad_length = 1'b0;
    int patched_bytes = 0;
    bit used[256];
    bit blocks[16];
    int block_count = 0;
    mz_model_patch patches[$];
    mz_model_template entry;

    // Decode the descriptors that are present
    for (int i = 0; i < npatch && 1 + i / 4 < words.size(); i++) begin
      mz_model_patch patch = new();
      logic [31:0] desc = words[1+i/4][i%4*32+:32];
      patch.offset = int'(desc[7:0]);
      patch.width = int'(desc[12:8]);
      patch.kind = mz_pkg::patch_kind_e'(desc[16:13]);
      patch.arg = int'(desc[31:24]);
      patches.push_back(patch);
    end

    if (len == 0 || len > 256 || npatch > 8 || words.size() != 1 + patch_words ||
        int'(words[0][15:8]) != 1 + patch_words)
      bad_length = 1'b1;
    if (tmpl >= Templates || sid >= Sessions || offset % 16 != 0 ||
        offset + len > mz_pkg::CfgHostBufBytes)
      bad_field = 1'b1;
    foreach (patches[i]) begin
      mz_model_patch patch = patches[i];
      if (int'(patch.kind) > 4 || !patch_width_ok(
              int'(patch.kind), patch.width
          ) || patch.offset + patch.width > len)
        bad_field = 1'b1;
      if ((patch.kind == mz_pkg::PATCH_BIN_CTR || patch.kind == mz_pkg::PATCH_ASCII_CTR) && patch.arg >= 2)
        bad_field = 1'b1;
      if (patch.kind == mz_pkg::PATCH_TICK_BIN && patch.arg > 5) bad_field = 1'b1;
      if (patch.kind == mz_pkg::PATCH_SUM8 && patch.arg >= patch.offset) bad_field = 1'b1;
      for (int j = patch.offset; j < patch.offset + patch.width && j < 256; j++) begin
        if (used[j]) bad_field = 1'b1;
        used[j] = 1'b1;
        if (!blocks[j/16]) block_count++;
        blocks[j/16] = 1'b1;
      end
      patched_bytes += patch.width;
    end

    // A SUM8 range must hold no other SUM8 field, and no two SUM8 ranges start in one field
    foreach (patches[i]) begin
      if (patches[i].kind != mz_pkg::PATCH_SUM8) continue;
      foreach (patches[j]) begin
        if (j == i || patches[j].kind != mz_pkg::PATCH_SUM8) continue;
        if (patches[j].offset < patches[i].offset &&
            patches[j].offset + patches[j].width > patches[i].arg)
          bad_field = 1'b1;
        foreach (patches[k]) begin
          if (patches[i].arg >= patches[k].offset &&
              patches[i].arg < patches[k].offset + patches[k].width &&
              patches[j].arg >= patches[k].offset &&
              patches[j].arg < patches[k].offset + patches[k].width)
            bad_field = 1'b1;
        end
      end
    end
    if (bad_field) begin
      expect_done(words[0], 8'h03, '0, '0, "TMPL_LOAD");
      return;
    end
    if (bad_length) begin
      expect_done(words[0], 8'h02, '0, '0, "TMPL_LOAD");
      return;
    end
    if (patched_bytes > 32 || block_count > 4) begin
      expect_done(words[0], 8'h0b, '0, '0, "TMPL_LOAD");
      return;
    end
    if (!sessions[sid].installed) begin
      expect_done(words[0], 8'h04, '0, '0, "TMPL_LOAD");
      return;
    end
    entry = templates[tmpl];
    if (entry.users != 0) begin
      expect_done(words[0], 8'h0a, '0, '0, "TMPL_LOAD");
      return;
    end
    entry.loaded = 1'b1;
    entry.sid = sid;
    entry.len = len;
    entry.body = buffer_read(offset, len);
    entry.patches = patches;
    note($sformatf("template %0d for session %0d, %0d bytes, %0d patches", tmpl, sid, len, npatch));
    expect_done(words[0], 8'h00, '0, '0, "TMPL_LOAD");
  endfunction

  // ---------------------------------------------------------------------------
  // Trigger placement
  // ---------------------------------------------------------------------------

  function logic [31:0] rotl(logic [31:0] value, int count);
    return (value << count) | (value >> (32 - count));
  endfunction

  function int bucket_of(int bank, logic [31:0] instr);
    logic [31:0] mixed;
    logic [15:0] hash;
    if (bank == 0) begin
      mixed = instr ^ rotl(instr, 7) ^ rotl(instr, 19);
      hash  = mixed[15:0] ^ mixed[31:16];
    end else begin
      mixed = instr ^ rotl(instr, 13) ^ rotl(instr, 25) ^ 32'h2545f491;
      for (int i = 0; i < 16; i++) hash[i] = mixed[15-i];
      hash ^= mixed[31:16];
    end
    return int'(hash) % Buckets;
  endfunction

  function int used_ways(int bank, int bucket);
    int count = 0;
    for (int way = 0; way < Ways; way++) if (bank_table[bank][bucket][way] >= 0) count++;
    return count;
  endfunction

  function int free_way(int bank, int bucket);
    for (int way = 0; way < Ways; way++) if (bank_table[bank][bucket][way] < 0) return way;
    return -1;
  endfunction

  function void put_way(int trg, int bank, int bucket, int way);
    bank_table[bank][bucket][way] = trg;
    triggers[trg].in_cam = 1'b0;
    triggers[trg].bank = bank;
    triggers[trg].bucket = bucket;
    triggers[trg].way = way;
  endfunction

  function int cam_used();
    int count = 0;
    foreach (cam_table[i]) if (cam_table[i] >= 0) count++;
    return count;
  endfunction

  // Place a trigger as ARM does; returns 0 when no place is free
  function bit place(int trg, logic [31:0] instr);
    int bucket0 = bucket_of(0, instr);
    int bucket1 = bucket_of(1, instr);
    int used0 = used_ways(0, bucket0);
    int used1 = used_ways(1, bucket1);
    if (used0 < Ways || used1 < Ways) begin
      int bank = (used1 < used0) ? 1 : 0;
      int bucket = bank ? bucket1 : bucket0;
      put_way(trg, bank, bucket, free_way(bank, bucket));
      return 1'b1;
    end

    // Move one resident to its other bucket
    for (int bank = 0; bank < 2; bank++) begin
      int bucket = bank ? bucket1 : bucket0;
      for (int way = 0; way < Ways; way++) begin
        int resident = bank_table[bank][bucket][way];
        int other_bucket = bucket_of(1 - bank, triggers[resident].instr);
        int other_way = free_way(1 - bank, other_bucket);
        if (other_way >= 0) begin
          put_way(resident, 1 - bank, other_bucket, other_way);
          put_way(trg, bank, bucket, way);
          return 1'b1;
        end
      end
    end

    foreach (cam_table[i]) begin
      if (cam_table[i] < 0) begin
        cam_table[i] = trg;
        triggers[trg].in_cam = 1'b1;
        triggers[trg].bank = 0;
        triggers[trg].bucket = 0;
        triggers[trg].way = i;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void unplace(int trg);
    mz_model_trigger trigger = triggers[trg];
    if (trigger.in_cam) cam_table[trigger.way] = -1;
    else bank_table[trigger.bank][trigger.bucket][trigger.way] = -1;
    drain();
  endfunction

  // Move CAM entries back into free bucket ways, lowest entry first
  function void drain();
    foreach (cam_table[i]) begin
      int trg = cam_table[i];
      if (trg >= 0) begin
        int bucket0 = bucket_of(0, triggers[trg].instr);
        int bucket1 = bucket_of(1, triggers[trg].instr);
        int used0 = used_ways(0, bucket0);
        int used1 = used_ways(1, bucket1);
        if (used0 < Ways || used1 < Ways) begin
          int bank = (used1 < used0) ? 1 : 0;
          int bucket = bank ? bucket1 : bucket0;
          cam_table[i] = -1;
          put_way(trg, bank, bucket, free_way(bank, bucket));
        end
      end
    end
  endfunction

  function logic [15:0] place_code(int trg);
    mz_model_trigger trigger = triggers[trg];
    if (trigger.in_cam) return 16'h8000 | 16'(trigger.way);
    return (16'(trigger.bank) << 14) | (16'(trigger.bucket) << 2) | 16'(trigger.way);
  endfunction

  function void arm(logic [127:0] words[$]);
    bit modify = (words[0][7:0] == 8'h06);
    string name = modify ? "MODIFY" : "ARM";
    int trg = int'(words[0][43:32]);
    int tmpl = int'(words[0][56:48]);
    int cond = int'(words[0][67:65]);
    int fires = int'(words[0][79:72]);
    logic [31:0] instr = words[0][119:88];
    mz_model_trigger trigger;
    bit cam_was_empty = (cam_used() == 0);
    logic [63:0] detail;
    if (words.size() != 2 || words[0][15:8] != 2) begin
      expect_done(words[0], 8'h02, '0, '0, name);
      return;
    end
    if (trg >= Triggers || tmpl >= Templates || fires == 0 || cond > 5) begin
      expect_done(words[0], 8'h03, '0, '0, name);
      return;
    end
    trigger = triggers[trg];
    if (modify && !trigger.armed) begin
      expect_done(words[0], 8'h06, '0, '0, name);
      return;
    end
    if (!templates[tmpl].loaded) begin
      expect_done(words[0], 8'h05, '0, '0, name);
      return;
    end
    if (!sessions[templates[tmpl].sid].installed) begin
      expect_done(words[0], 8'h04, '0, '0, name);
      return;
    end
    if (!modify && trigger.armed) begin
      expect_done(words[0], 8'h09, '0, '0, name);
      return;
    end

    // Place the trigger, again for MODIFY when the instrument changes
    if (!modify || instr != trigger.instr) begin
      int bank = trigger.bank;
      int bucket = trigger.bucket;
      int way = trigger.way;
      bit in_cam = trigger.in_cam;
      if (modify) begin
        if (in_cam) cam_table[way] = -1;
        else bank_table[bank][bucket][way] = -1;
      end
      trigger.instr = instr;
      if (!place(trg, instr)) begin
        if (modify) begin
          if (in_cam) cam_table[way] = trg;
          else bank_table[bank][bucket][way] = trg;
        end
        expect_done(words[0], 8'h08, '0, '0, name);
        return;
      end
    end

    if (modify) templates[trigger.tmpl].users--;
    else begin
      trigger.stamp = next_stamp;
      next_stamp++;
    end
    trigger.armed = 1'b1;
    trigger.tmpl = tmpl;
    trigger.sid = templates[tmpl].sid;
    trigger.generation = sessions[trigger.sid].generation;
    trigger.side = words[0][64];
    trigger.cond = mz_pkg::cond_e'(cond);
    trigger.spec = mz_pkg::spec_e'(words[0][68]);
    trigger.fires = fires;
    trigger.price = words[1][63:0];
    templates[tmpl].users++;
    detail = '0;
    detail[15:0] = place_code(trg);
    detail[47:24] = trigger.stamp;
    note($sformatf(
         "%s trigger %0d instr=0x%08x price=%0d fires=%0d place=0x%04x stamp=%0d",
         name,
         trg,
         instr,
         trigger.price,
         fires,
         place_code(
             trg
         ),
         trigger.stamp
         ));
    expect_done(words[0], 8'h00, detail,
                (cam_was_empty || place_settled) ? 64'hffffff00ffff : 64'hffffff000000, name);
  endfunction

  function void disarm(logic [127:0] words[$]);
    int trg = int'(words[0][43:32]);
    mz_model_trigger trigger;
    logic [63:0] detail = '0;
    if (words.size() != 1 || words[0][15:8] != 1) begin
      expect_done(words[0], 8'h02, '0, '0, "DISARM");
      return;
    end
    if (trg >= Triggers) begin
      expect_done(words[0], 8'h03, '0, '0, "DISARM");
      return;
    end
    trigger = triggers[trg];
    if (!trigger.armed && trigger.outstanding == 0) begin
      expect_done(words[0], 8'h06, '0, '0, "DISARM");
      return;
    end
    detail[15:8] = 8'(trigger.outstanding);
    if (!trigger.armed) detail[1:0] = 2'd2;
    else begin
      detail[1:0]   = (trigger.outstanding > 0) ? 2'd1 : 2'd0;
      trigger.armed = 1'b0;
      templates[trigger.tmpl].users--;
      unplace(trg);
    end
    // Fires still in flight may be reported before the DISARM runs
    expect_done(words[0], 8'h00, detail, (trigger.outstanding > 0) ? 64'h0 : 64'hffff, "DISARM");
  endfunction

  function void counter_set(logic [127:0] words[$]);
    int sid = int'(words[0][37:32]);
    int ctr = int'(words[0][47:40]);
    if (words.size() != 1 || words[0][15:8] != 1) begin
      expect_done(words[0], 8'h02, '0, '0, "CTR_SET");
      return;
    end
    if (sid >= Sessions || ctr >= 2) begin
      expect_done(words[0], 8'h03, '0, '0, "CTR_SET");
      return;
    end
    if (!sessions[sid].installed) begin
      expect_done(words[0], 8'h04, '0, '0, "CTR_SET");
      return;
    end
    sessions[sid].counters[ctr] = words[0][127:64];
    expect_done(words[0], 8'h00, '0, '0, "CTR_SET");
  endfunction

  function void raw_send(logic [127:0] words[$]);
    int offset = int'(words[0][79:64]);
    int len = int'(words[0][95:80]);
    mz_expect_frame frame;
    if (len < 14 || len > 1518 || offset + len > mz_pkg::CfgHostBufBytes) begin
      expect_done(words[0], 8'h02, '0, '0, "RAW_SEND");
      return;
    end
    frame = new();
    frame.kind = mz_expect_frame::KIND_RAW;
    frame.sid = -1;
    frame.data = buffer_read(offset, len);
    frame.context_text = $sformatf("RAW_SEND of %0d bytes", len);
    frames.push_back(frame);
    expect_done(words[0], 8'h00, 64'(len), '1, "RAW_SEND");
  endfunction

  function void host_send(logic [127:0] words[$]);
    int sid = int'(words[0][53:48]);
    int offset = int'(words[0][79:64]);
    int len = int'(words[0][95:80]);
    mz_model_session session;
    mz_model_message message;
    if (len == 0 || offset + len > mz_pkg::CfgHostBufBytes || words[0][15:8] != 1) begin
      expect_done(words[0], 8'h02, '0, '0, "HOST_SEND");
      return;
    end
    if (sid >= Sessions) begin
      expect_done(words[0], 8'h03, '0, '0, "HOST_SEND");
      return;
    end
    session = sessions[sid];
    if (!session.installed) begin
      expect_done(words[0], session.handed_back ? 8'h0d : 8'h04, '0, '0, "HOST_SEND");
      return;
    end
    if (session.mode != mz_pkg::MODE_TCP && len > 16384) begin
      expect_done(words[0], 8'h02, '0, '0, "HOST_SEND");
      return;
    end
    if (host_pending[sid].size() >= HostQueue) begin
      expect_done(words[0], 8'h07, '0, '0, "HOST_SEND");
      return;
    end
    host_pending[sid].push_back(int'(words[0][31:16]));
    message = new();
    message.word = words[0];
    message.sid = sid;
    message.data = buffer_read(offset, len);
    message.started = 1'b0;
    message.wire_len = len + ((session.mode == mz_pkg::MODE_TCP) ? 0 : 22);
    message.sent = 0;
    message.written_cycle = mz_now();
    message.accepted_cycle = -1;
    message.hold_until = -1;
    message.idle_start = engine_idle(sid) && session.snd_una == session.snd_nxt &&
        may_start(sid, message);
    // The message starts only once dispatched, which the ports do not show, so it waits here
    // until the wire shows it or a fire (see resolve_frame)
    waiting[sid].push_back(message);
  endfunction

  // Nothing is expected on the wire or the event stream but received data, and the session
  // holds no message or fire
  function bit engine_idle(int sid);
    if (frames.size() > 0 || waiting[sid].size() > 0 || sending[sid].size() > 0 ||
        deferred[sid].size() > 0)
      return 1'b0;
    foreach (events[i]) if (events[i].etype != mz_pkg::EVT_RX) return 1'b0;
    return 1'b1;
  endfunction

  // The command's last beat was taken by this cycle
  function void command_accepted(logic [127:0] word, longint cycle);
    for (int i = 0; i < Sessions; i++)
    for (int j = 0; j < waiting[i].size(); j++) begin
      mz_model_message message = waiting[i][j];
      if (message.word[31:16] == word[31:16] && message.accepted_cycle < 0) begin
        message.accepted_cycle = cycle;
        message.hold_until = cycle + StartDecisionCycles + HitSeenCycles;
      end
    end
  endfunction

  // Only an idle engine gives the start decision its fixed time
  function void engine_busy(int except_sid = -1);
    for (int i = 0; i < Sessions; i++)
    for (int j = 0; j < waiting[i].size(); j++)
    if (i != except_sid) waiting[i][j].idle_start = 1'b0;
  endfunction

  // A fire that went ahead of a waiting message must have been seen by the start rule before
  // the start was confirmed, or while a hit ahead of it still held the start
  function void check_fire_ahead(int sid, mz_model_fire item, longint taken);
    mz_model_message message = waiting[sid][0];
    longint seen = item.tick.last_beat_cycle + HitSeenCycles;
    if (!message.idle_start || message.accepted_cycle < 0) return;
    if (seen > message.hold_until)
      outcome_faults.push_back($sformatf(
                               "session %0d: message of %0d bytes (tag %0d) started late: the HOST_SEND was taken by cycle %0d on an idle engine, but the fire of trigger %0d from the tick of cycle %0d went ahead of it (start held at most to cycle %0d)",
                               sid,
                               message.data.size(),
                               message.word[31:16],
                               message.accepted_cycle,
                               item.trg,
                               item.tick.last_beat_cycle,
                               message.hold_until
                               ));
    else if (taken > message.hold_until) message.hold_until = taken;
  endfunction

  // A message starts when all of it fits the peer window, cwnd and the ring, or when
  // nothing is unacknowledged and its first segment fits the peer window
  function bit may_start(int sid, mz_model_message message);
    mz_model_session session = sessions[sid];
    longint outstanding = longint'(session.snd_nxt - session.snd_una);
    longint window = longint'(session.peer_wnd) << session.peer_wscale;
    longint floor = longint'(session.cwnd_floor) * session.mss;
    longint congestion = (session.cwnd > floor) ? session.cwnd : floor;
    longint ring_used = longint'(session.snd_nxt - session.ring_tail) + message.wire_len;
    int first = (message.wire_len < session.mss) ? message.wire_len : session.mss;
    if (outstanding + message.wire_len <= window && outstanding + message.wire_len <= congestion &&
        ring_used <= (longint'(1) << session.ring_log2))
      return 1'b1;
    return outstanding == 0 && first <= window;
  endfunction

  // Start queued messages in order while the start rule holds, behind every fire that hit
  // before them
  function void start_messages(int sid);
    mz_model_session session = sessions[sid];
    settle_fires(sid);
    while (session.installed && waiting[sid].size() > 0 && may_start(
        sid, waiting[sid][0]
    ))
    start_message(sid);
  endfunction

  // Take every deferred fire of a session as gone ahead of the waiting messages
  function void settle_fires(int sid);
    while (deferred[sid].size() > 0) begin
      mz_model_fire item = deferred[sid].pop_front();
      fire_head(item);
    end
  endfunction

  // Settle every session at the end of a run: fires first, then messages that may start
  function void settle_all();
    settle_disabled_end();
    foreach (sessions[i]) start_messages(i);
  endfunction

  // Record bytes of a waiting message as they would go on the wire if it started now
  function mz_bytes_t message_bytes(int sid, mz_model_message message);
    mz_model_session session = sessions[sid];
    if (session.mode == mz_pkg::MODE_TCP) return message.data;
    return mz_tls_record(session.mode, session.key, session.iv, session.rec_seq, message.data);
  endfunction

  // The wire shows a frame of a session that no prediction covers. Decide from it whether
  // the oldest deferred fire or the oldest waiting message went first, until a frame of
  // the session is predicted. A frame that starts the message's bytes at snd_nxt is the
  // message; anything else is the fire.
  function void resolve_frame(int sid, mz_bytes_t payload, bit aborted, logic [31:0] seq,
                              longint first_beat);
    mz_model_session session = sessions[sid];
    // A frame that starts before the tick of the waiting fire is not that fire's frame
    if (disabled_held[sid].size() > 0) begin
      foreach (frames[i]) if (frames[i].sid == sid) return;
      if (first_beat >= disabled_held[sid][0].tick.last_beat_cycle) disabled_frame(sid, first_beat);
      return;
    end
    for (int round = 0; round < 64; round++) begin
      bit has_fire = deferred[sid].size() > 0;
      bit has_message = session.installed && waiting[sid].size() > 0;
      bit is_message = 1'b0;
      foreach (frames[i]) if (frames[i].sid == sid) return;
      if (!has_fire && !has_message) return;
      if (has_message && !aborted && seq == session.snd_nxt && payload.size() > 0) begin
        mz_bytes_t bytes = message_bytes(sid, waiting[sid][0]);
        is_message = payload.size() <= bytes.size();
        for (int i = 0; is_message && i < payload.size(); i++)
        is_message = (payload[i] == bytes[i]);
      end
      if (has_message && (is_message || !has_fire)) begin
        if (has_fire) messages_before_fire++;
        check_start(sid, waiting[sid][0], first_beat);
        start_message(sid);
      end else if (deferred[sid][0].open) begin
        // A refused fire may end without a frame, so its event decides and the frame waits
        return;
      end else begin
        if (has_message) begin
          fires_before_message++;
          check_fire_ahead(sid, deferred[sid][0], first_beat - TakeToBeatCycles);
        end
        fire_head(deferred[sid].pop_front());
      end
    end
  endfunction

  // A fire of the trigger still waits for the wire to decide it
  function bit fire_undecided(int trg);
    for (int i = 0; i < Sessions; i++)
    for (int j = 0; j < deferred[i].size(); j++) if (deferred[i][j].trg == trg) return 1'b1;
    for (int i = 0; i < Sessions; i++)
    for (int j = 0; j < disabled_held[i].size(); j++)
    if (disabled_held[i][j].trg == trg) return 1'b1;
    return 1'b0;
  endfunction

  // Refusals an open fire can get before it reaches the head of its session: QUEUE_FULL as it
  // joins the fire queue, and SESSION, KILL or RATE at the compare of its tick
  function int early_outcomes(mz_model_fire item);
    mz_model_session session = sessions[item.sid];
    int at_hit = outcome_bit(mz_pkg::RSN_QUEUE_FULL) | outcome_bit(mz_pkg::RSN_KILL);
    int outcomes = item.hit_outcomes & at_hit;
    outcomes |= rate_outcomes(session, item.tick.last_beat_cycle) & outcome_bit(mz_pkg::RSN_RATE);
    if (!session.installed || item.generation != session.generation)
      outcomes |= outcome_bit(mz_pkg::RSN_SESSION);
    return outcomes;
  endfunction

  // Settle an open fire with a refusal decided before the head of its session
  function bit resolve_early(int sid, int trg, int reason);
    int index = -1;
    mz_model_fire item;
    mz_model_fire head = deferred[sid][0];
    if (!(reason inside {mz_pkg::RSN_QUEUE_FULL, mz_pkg::RSN_RATE, mz_pkg::RSN_KILL,
                         mz_pkg::RSN_SESSION}))
      return 1'b0;

    // Leave a refusal that the head of the session allows to the head
    if (reason != mz_pkg::RSN_QUEUE_FULL && head.open && head.trg == trg) begin
      int allowed = allowed_outcomes(head, mz_now());
      if (allowed[reason+1]) return 1'b0;
    end

    // Such a refusal is sent as its hit is decided, while older fires of the trigger may still
    // wait behind a message. Hits join their session's fire queue in order, so a QUEUE_FULL
    // goes to the oldest fire of the trigger that hit after the session's last QUEUE_FULL.
    // A refusal at the compare goes to the newest fire of the trigger that allows it. A hit
    // reaches the session table no sooner than the fourth cycle after its tick.
    for (int j = 0; j < deferred[sid].size(); j++) begin
      mz_model_fire candidate = deferred[sid][j];
      int early = early_outcomes(candidate);
      if (!candidate.open || candidate.trg != trg || !early[reason+1] ||
          candidate.tick.last_beat_cycle + HitSeenCycles > mz_now())
        continue;
      if (reason != mz_pkg::RSN_QUEUE_FULL) index = j;
      else if (candidate.order > queue_full_order[sid] && index < 0) index = j;
    end
    if (index < 0) return 1'b0;

    // Refuse it without a frame
    item = deferred[sid][index];
    deferred[sid].delete(index);
    if (reason == mz_pkg::RSN_QUEUE_FULL) queue_full_order[sid] = item.order;
    note($sformatf(
         "REFUSED of trigger %0d reason %0d settles its fire from %s",
         trg,
         reason,
         item.tick.describe()
         ));
    rate_apply(sessions[sid], item.tick.last_beat_cycle,
               !(reason inside {mz_pkg::RSN_RATE, mz_pkg::RSN_KILL, mz_pkg::RSN_SESSION}));
    expect_refused(trg, sid, item.tmpl, reason, $sformatf(
                   "trigger %0d on %s, before the head of its session", trg, item.tick.describe()));
    return 1'b1;
  endfunction

  // A FIRED or REFUSED event of a deferred fire arrived before any frame decided its place.
  // The fire went first if its outcome now matches the event, otherwise the message did.
  // FIRED and the refusals of the head keep session order. A refusal decided before the head
  // goes to a fire of its trigger that can have it, wherever that fire waits.
  function void resolve_outcome(int trg, bit fired, int reason, logic [31:0] seq);
    int sid = -1;
    if (disabled_outcome(trg, fired, reason)) return;
    for (int i = 0; i < Sessions; i++)
    for (int j = 0; j < deferred[i].size(); j++) if (sid < 0 && deferred[i][j].trg == trg) sid = i;
    if (sid < 0) return;
    if (!fired && resolve_early(sid, trg, reason)) return;
    for (int round = 0; round < 64 && deferred[sid].size() > 0; round++) begin
      mz_model_fire item = deferred[sid][0];
      // An open fire waits for its own outcome, which comes first from its source
      if (item.open && item.trg != trg) return;
      if (item.trg == trg && waiting[sid].size() > 0 && sessions[sid].installed) begin
        int now_reason = head_reason(sid, item.tmpl);
        bit agrees = fired ? (now_reason < 0 && seq == sessions[sid].snd_nxt) :
            (now_reason == reason);
        if (item.open) begin
          int allowed = allowed_outcomes(item, mz_now());
          agrees = fired ? (allowed[0] && seq == sessions[sid].snd_nxt) : allowed[reason+1];
        end
        if (!agrees) begin
          messages_before_fire++;
          check_start(sid, waiting[sid][0], mz_now());
          start_message(sid);
          continue;
        end
      end
      void'(deferred[sid].pop_front());
      if (waiting[sid].size() > 0) begin
        fires_before_message++;
        if (sessions[sid].installed) check_fire_ahead(sid, item, mz_now());
      end
      if (item.open) begin
        decide_open(item, fired ? -1 : reason, allowed_outcomes(item, mz_now()));
        return;
      end
      fire_head(item);
      if (item.trg == trg) return;
    end
  endfunction

  // The DONE of a message that the model still holds arrived: it has started
  function void resolve_done(logic [15:0] tag);
    for (int i = 0; i < Sessions; i++)
    for (int j = 0; j < waiting[i].size(); j++) begin
      if (waiting[i][j].word[31:16] == tag) begin
        // An open fire waits for its own event, and the DONE waits with it, so that the
        // frames on the wire place the message
        for (int k = 0; k < deferred[i].size(); k++) if (deferred[i][k].open) return;
        settle_fires(i);
        while (waiting[i].size() > 0 && waiting[i][0].word[31:16] != tag) start_message(i);
        if (waiting[i].size() > 0) start_message(i);
        return;
      end
    end
  endfunction

  // The start rule held at some point since the write, as far as the wire shows. The
  // engine may have started the message well before its first frame, so the check takes
  // the widest window edge and the largest cwnd since the write.
  function bit could_start(int sid, mz_model_message message);
    mz_model_session session = sessions[sid];
    logic [31:0] base = session.snd_una - 32'h4000_0000;
    logic [31:0] right_edge = base + window_edge[sid].widest_since(base, message.written_cycle);
    longint outstanding = longint'(session.snd_nxt - session.snd_una);
    longint floor = longint'(session.cwnd_floor) * session.mss;
    longint largest = longint'(cwnd_history[sid].widest_since(0, message.written_cycle));
    longint congestion = (largest > floor) ? largest : floor;
    longint ring_used = longint'(session.snd_nxt - session.ring_tail) + message.wire_len;
    int first = (message.wire_len < session.mss) ? message.wire_len : session.mss;
    if ($signed(
            right_edge - (session.snd_nxt + 32'(message.wire_len))
        ) >= 0 && outstanding + message.wire_len <= congestion &&
            ring_used <= (longint'(1) << session.ring_log2))
      return 1'b1;
    return outstanding == 0 && $signed(right_edge - (session.snd_nxt + 32'(first))) >= 0;
  endfunction

  // A message the wire shows started must have met the start rule
  function void check_start(int sid, mz_model_message message, longint first_beat);
    // A test that tells the model of a message only after it left gives no state to check
    if (first_beat < message.written_cycle) return;
    if (!could_start(sid, message))
      start_violations.push_back($sformatf(
                                 "session %0d: message of %0d bytes (tag %0d) started at 0x%08x against the start rule: snd_una 0x%08x, peer window %0d, cwnd %0d, floor %0d, ring tail 0x%08x",
                                 sid,
                                 message.data.size(),
                                 message.word[31:16],
                                 sessions[sid].snd_nxt,
                                 sessions[sid].snd_una,
                                 longint'(sessions[sid].peer_wnd) << sessions[sid].peer_wscale,
                                 sessions[sid].cwnd,
                                 sessions[sid].cwnd_floor * sessions[sid].mss,
                                 sessions[sid].ring_tail
                                 ));
  endfunction

  // A host segment that left whole must have fitted the peer window at some point since its
  // message was written, the ring behind the oldest segment not wholly acknowledged, and the
  // descriptors. The model's acknowledgments run ahead of the engine's, so each bound here
  // is one the engine must also have met.
  function string segment_fault(mz_expect_frame frame, int payload_bytes, longint first_beat);
    mz_model_session session = sessions[frame.sid];
    logic [31:0] end_seq = frame.seq + 32'(payload_bytes);
    longint since = (frame.message != null) ? frame.message.written_cycle : frame.earliest_cycle;
    logic [31:0] base = session.snd_una - 32'h4000_0000;
    logic [31:0] edge_distance = window_edge[frame.sid].widest_since(base, since);
    int in_use = 0;
    // A test that tells the model of a message only after its frames left has no window
    // history to check them against
    if (first_beat < since) return "";
    if ($signed(end_seq - (base + edge_distance)) > 0)
      return $sformatf(
          "segment 0x%08x-0x%08x passes every peer window edge since its message was written (widest 0x%08x)",
          frame.seq,
          end_seq,
          base + edge_distance
      );
    if (longint'(end_seq - session.ring_tail) > (longint'(1) << session.ring_log2))
      return $sformatf(
          "segment 0x%08x-0x%08x passes the ring room behind 0x%08x",
          frame.seq,
          end_seq,
          session.ring_tail
      );
    foreach (session.segment_ends[i]) if ($signed(session.segment_ends[i] - end_seq) <= 0) in_use++;
    if (in_use > mz_pkg::CfgDescPerSession)
      return $sformatf(
          "segment 0x%08x-0x%08x is one of %0d unacknowledged segments", frame.seq, end_seq, in_use
      );
    return "";
  endfunction

  // Start the oldest waiting message; it takes its sequence and record numbers here
  function void start_message(int sid);
    mz_model_session session = sessions[sid];
    begin
      mz_model_message message = waiting[sid].pop_front();
      mz_bytes_t payload = message.data;
      message.started = 1'b1;
      message.seq = session.snd_nxt;
      message.rec_seq = session.rec_seq;
      if (session.mode != mz_pkg::MODE_TCP) begin
        payload = mz_tls_record(session.mode, session.key, session.iv, session.rec_seq, payload);
        session.rec_seq++;
      end
      sending[sid].push_back(message);
      note($sformatf(
           "session %0d: message of %0d bytes starts at 0x%08x, record %0d",
           sid,
           message.data.size(),
           message.seq,
           message.rec_seq
           ));
      host_segments(sid, payload, message, $sformatf(
                    "HOST_SEND of %0d bytes on session %0d", message.data.size(), sid));
      expect_done(message.word, 8'h00, 64'(message.data.size()), '1, "HOST_SEND");
    end
  endfunction

  // A started message with bytes that have not left yet
  function bit message_open(int sid);
    for (int i = 0; i < sending[sid].size(); i++)
    if (sending[sid][i].sent < sending[sid][i].wire_len) return 1'b1;
    return 1'b0;
  endfunction

  // A host segment left whole
  function void frame_left(mz_expect_frame frame, int payload_bytes);
    if (frame.message == null) return;
    frame.message.sent += payload_bytes;
    if (committed_at[frame.sid].exists(frame.seq + 32'(payload_bytes)))
      committed_at[frame.sid][frame.seq+32'(payload_bytes)] = mz_now();
    while (sending[frame.sid].size() > 0 &&
           sending[frame.sid][0].sent >= sending[frame.sid][0].wire_len) begin
      mz_model_message message = sending[frame.sid].pop_front();
      // The last segment was on the wire when its session stopped, so the message is whole
      if (cut_reason[frame.sid] >= 0)
        expect_done(message.word, 8'h00, 64'(message.data.size()), '1,
                    "HOST_SEND whose last segment left at the handback");
    end
    if (!message_open(frame.sid)) release_behind(frame.sid);
  endfunction

  // The next segment of the started message does not fit the peer window
  function bit message_window_blocked(int sid);
    mz_model_session session = sessions[sid];
    logic [31:0] right_edge = session.snd_una + 32'(longint'(session.peer_wnd) << session.peer_wscale);
    for (int i = 0; i < sending[sid].size(); i++) begin
      mz_model_message message = sending[sid][i];
      int left = message.wire_len - message.sent;
      if (left <= 0) continue;
      if (left > session.mss) left = session.mss;
      return $signed((message.seq + 32'(message.sent + left)) - right_edge) > 0;
    end
    return 1'b0;
  endfunction

  function int held_behind(int sid = -1);
    int count = 0;
    foreach (behind[i]) if (sid < 0 || i == sid) count += behind[i].size();
    return count;
  endfunction

  // Fires held behind a message reach the head of their session in order
  function void release_behind(int sid);
    while (behind[sid].size() > 0) fire_head(behind[sid].pop_front());
  endfunction

  // CTRL.enable is 0, or a write that clears it has not yet taken effect
  function bit engine_held();
    return disable_issued >= 0 && enable_effect < 0;
  endfunction

  // A write that clears CTRL.enable holds every fire frame that has not started by the time
  // it takes effect. Take back the prediction of the newest fire of each session whose frame
  // is not yet on the wire, with the sequence, record, IP ID and counter state it took, and
  // let the fire wait with those that reach the head while the engine is held.
  function void withdraw_fires();
    foreach (sessions[sid]) begin
      mz_model_session session = sessions[sid];
      mz_expect_frame frame = null;
      int frame_index = -1;
      int event_index = -1;
      int len;
      foreach (frames[i]) if (frames[i].sid == sid) frame_index = i;
      if (frame_index < 0) continue;
      frame = frames[frame_index];
      if (frame.kind != mz_expect_frame::KIND_FIRE || frame.abort || frame.fire == null) continue;
      len = templates[frame.fire.tmpl].len + ((session.mode == mz_pkg::MODE_TCP) ? 0 : 22);
      if (session.snd_nxt != frame.seq + 32'(len)) continue;
      if (env.mac_tx.current != null && env.mac_tx.current.size() >= 6 && 48'(mz_get_be(
              env.mac_tx.current.data, 0, 6
          )) == session.dst_mac)
        continue;
      foreach (events[i])
      if (events[i].etype == mz_pkg::EVT_FIRED && events[i].key == frame.trg) event_index = i;
      if (event_index < 0) continue;

      // Undo the commit of the fire
      session.snd_nxt = frame.seq;
      session.ip_id--;
      void'(session.segment_ends.pop_back());
      committed_at[sid].delete(frame.seq + 32'(len));
      if (session.mode != mz_pkg::MODE_TCP) session.rec_seq--;
      foreach (templates[frame.fire.tmpl].patches[i]) begin
        mz_model_patch patch = templates[frame.fire.tmpl].patches[i];
        bit seen = 1'b0;
        if (patch.kind != mz_pkg::PATCH_BIN_CTR && patch.kind != mz_pkg::PATCH_ASCII_CTR) continue;
        for (int j = 0; j < i; j++) begin
          mz_model_patch other = templates[frame.fire.tmpl].patches[j];
          if ((other.kind == mz_pkg::PATCH_BIN_CTR || other.kind == mz_pkg::PATCH_ASCII_CTR) &&
              other.arg == patch.arg)
            seen = 1'b1;
        end
        if (!seen) session.counters[patch.arg]--;
      end
      frames.delete(frame_index);
      events.delete(event_index);
      predicted_fires--;
      note($sformatf("fire of trigger %0d held by the write that clears CTRL.enable", frame.trg));
      disabled_held[sid].push_front(frame.fire);
    end
  endfunction

  function void refuse_stale(mz_model_fire item, string why);
    expect_refused(item.trg, item.sid, item.tmpl, mz_pkg::RSN_STALE, $sformatf(
                   "trigger %0d on %s, %s", item.trg, item.tick.describe(), why));
  endfunction

  // The write that sets CTRL.enable again has been answered. A fire that was still held when
  // its wait passed FIRE_WAIT_LIMIT is refused with STALE, and one that can reach the wire
  // within the limit goes to the head of its session. The wire decides those in between.
  function void settle_disabled();
    foreach (disabled_held[sid]) begin
      while (disabled_held[sid].size() > 0) begin
        mz_model_fire item = disabled_held[sid][0];
        longint tick_cycle = item.tick.last_beat_cycle;
        if (enable_effect > tick_cycle + HitSeenCycles + longint'(fire_wait_limit)) begin
          void'(disabled_held[sid].pop_front());
          refuse_stale(item, $sformatf("held while CTRL.enable was 0 until cycle %0d", enable_effect
                       ));
        end else if (enable_effect + TickToWireCycles <= tick_cycle + longint'(fire_wait_limit))
        begin
          void'(disabled_held[sid].pop_front());
          fire_head(item, -3);
        end else break;
      end
    end
  endfunction

  // A frame of a session whose fire waits while the engine is held. It may start before the
  // clearing write takes effect, or after the enable and within FIRE_WAIT_LIMIT.
  function void disabled_frame(int sid, longint first_beat);
    mz_model_fire item = disabled_held[sid].pop_front();
    longint tick_cycle = item.tick.last_beat_cycle;
    bit early = disable_effect < 0 || first_beat < disable_effect;
    bit enabled = enable_effect >= 0 && first_beat >= enable_effect;
    if (!early && !enabled)
      outcome_faults.push_back($sformatf(
                               "trigger %0d on %s: frame started at cycle %0d while CTRL.enable was 0 (from cycle %0d)",
                               item.trg,
                               item.tick.describe(),
                               first_beat,
                               disable_effect
                               ));
    else if (!early && first_beat > tick_cycle + HitSeenCycles + longint'(fire_wait_limit))
      outcome_faults.push_back($sformatf(
                               "trigger %0d on %s: frame started %0d cycles after the tick, past FIRE_WAIT_LIMIT %0d, after a wait while CTRL.enable was 0, where the guide gives STALE",
                               item.trg,
                               item.tick.describe(),
                               first_beat - tick_cycle,
                               fire_wait_limit
                               ));
    fire_head(item, -3);
  endfunction

  // An outcome event of a fire that waits while the engine is held: 1 when it settles one
  function bit disabled_outcome(int trg, bit fired, int reason);
    foreach (disabled_held[sid]) begin
      mz_model_fire item;
      longint waited;
      if (disabled_held[sid].size() == 0 || disabled_held[sid][0].trg != trg) continue;
      item   = disabled_held[sid][0];
      waited = mz_now() - item.tick.last_beat_cycle;
      if (fired) begin
        disabled_frame(sid, mz_now());
        return 1'b1;
      end
      if (reason != mz_pkg::RSN_STALE) return 1'b0;
      void'(disabled_held[sid].pop_front());
      if (waited <= longint'(fire_wait_limit))
        outcome_faults.push_back($sformatf(
                                 "trigger %0d on %s: STALE after %0d cycles, FIRE_WAIT_LIMIT %0d",
                                 trg,
                                 item.tick.describe(),
                                 waited,
                                 fire_wait_limit
                                 ));
      refuse_stale(item, "held while CTRL.enable was 0");
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fires still held at the end: refused with STALE if their wait has passed the limit
  function void settle_disabled_end();
    foreach (disabled_held[sid]) begin
      while (disabled_held[sid].size() > 0) begin
        mz_model_fire item = disabled_held[sid].pop_front();
        if (mz_now() > item.tick.last_beat_cycle + HitSeenCycles + longint'(fire_wait_limit))
          refuse_stale(item, "still held at the end of the run");
        else
          outcome_faults.push_back($sformatf(
                                   "trigger %0d on %s: no outcome after a wait while CTRL.enable was 0",
                                   item.trg,
                                   item.tick.describe()
                                   ));
      end
    end
  endfunction

  // A segment of a cut message that starts this many cycles after the RST's last beat should
  // not have started. The slack covers the receive checks, the session state lag and a frame
  // start, none of which the guide bounds for a handback.
  localparam int CutSlack = 32;

  function bit started_after_cut(mz_expect_frame frame, longint first_cycle);
    return frame.message != null && cut_reason[frame.sid] >= 0 && cut_cycle[frame.sid] >= 0 &&
        first_cycle > cut_cycle[frame.sid] + CutSlack;
  endfunction

  // Hand a session back once its open message, if any, has stopped on the wire
  function void hand_back(int sid, int reason, longint at = -1);
    stopping[sid] = 1'b1;
    // Fires not yet started are refused
    while (behind[sid].size() > 0) begin
      mz_model_fire item = behind[sid].pop_front();
      expect_refused(item.trg, sid, item.tmpl, 5, $sformatf(
                     "trigger %0d held behind a message at the handback", item.trg));
    end
    if (!message_open(sid)) begin
      expect_handback(sid, reason, 0);
      return;
    end
    note($sformatf("session %0d: handback reason %0d waits for the cut message", sid, reason));
    // Drop the OK completions now, because the cut send completes before the HANDBACK event
    for (int i = 0; i < sending[sid].size(); i++) forget_done(sending[sid][i].word[31:16]);
    cut_reason[sid] = reason;
    cut_cycle[sid] = at;
    sessions[sid].installed = 1'b0;
    sessions[sid].handed_back = 1'b1;
  endfunction

  // The HANDBACK event of a session has arrived: settle a cut message from the bytes that
  // left. A started message of which no byte left is taken as not started, because the
  // wire cannot show whether it took its numbers.
  function void handback_seen(int sid);
    mz_model_session session = sessions[sid];
    bit settled = 1'b0;
    int partial = 0;
    int index = 0;
    stopping[sid] = 1'b0;
    if (cut_reason[sid] < 0) return;
    while (sending[sid].size() > 0) begin
      mz_model_message message = sending[sid].pop_front();
      forget_done(message.word[31:16]);
      if (!settled) begin
        settled = 1'b1;
        partial = message.sent;
        session.snd_nxt = message.seq + 32'(partial);
        session.rec_seq = message.rec_seq;
        if (partial > 0 && session.mode != mz_pkg::MODE_TCP) session.rec_seq++;
        expect_done(message.word, 8'h0d, 64'(partial), '1, "HOST_SEND cut by the handback");
      end else expect_done(message.word, 8'h0d, '0, '0, "HOST_SEND not started at the handback");
    end
    while (index < frames.size()) begin
      if (frames[index].sid == sid && frames[index].message != null) frames.delete(index);
      else index++;
    end
    while (session.segment_ends.size() > 0 && $signed(
        session.segment_ends[$] - session.snd_nxt
    ) > 0)
    void'(session.segment_ends.pop_back());
    session.installed = 1'b1;
    expect_handback(sid, cut_reason[sid], partial);
    cut_reason[sid] = -1;
  endfunction

  // Message cut into segments of at most mss bytes, PSH on the last. Under a held small
  // window every segment after the first goes as persist pieces of the window and a rest.
  function void host_segments(int sid, mz_bytes_t message, mz_model_message owner, string text);
    mz_model_session session = sessions[sid];
    int position = 0;
    int segment_left = 0;
    while (position < message.size()) begin
      mz_bytes_t payload;
      mz_expect_frame frame;
      int count;
      if (segment_left == 0) begin
        segment_left = message.size() - position;
        if (segment_left > session.mss) segment_left = session.mss;
      end
      count = segment_left;
      if (position > 0 && piece_limit[sid] > 0 && count > piece_limit[sid])
        count = piece_limit[sid];
      segment_left -= count;
      for (int i = 0; i < count; i++) payload.push_back(message[position+i]);
      position += count;
      frame = data_frame(
          sid,
          mz_expect_frame::KIND_HOST,
          -1,
          payload,
          (position == message.size()) ? (TcpFlagAck | TcpFlagPsh) : TcpFlagAck,
          text
      );
      frame.message = owner;
      // Decided by the wire, so the frame may have been built from the write on
      if (owner != null && owner.written_cycle < frame.earliest_cycle)
        frame.earliest_cycle = owner.written_cycle;
      frames.push_back(frame);
      commit(sid, payload.size());
    end
  endfunction

  // Frame of a session segment; IP ID, ACK and timestamps are set at comparison
  function mz_expect_frame data_frame(int sid, mz_expect_frame::kind_e kind, int trg,
                                      mz_bytes_t payload, logic [7:0] flags, string text);
    mz_model_session session = sessions[sid];
    mz_expect_frame  frame = new();
    frame.kind = kind;
    frame.sid = sid;
    frame.trg = trg;
    frame.seq = session.snd_nxt;
    frame.ts_on = session.ts_on;
    frame.ts_offset = session.ts_offset;
    frame.data = mz_build_frame(
        session.dst_mac,
        session.src_mac,
        session.vlan_on,
        session.vlan_tci,
        session.tos,
        session.ip_id,
        session.ttl,
        session.src_ip,
        session.dst_ip,
        session.src_port,
        session.dst_port,
        session.snd_nxt,
        session.rcv_nxt,
        flags,
        session.rcv_wnd,
        session.ts_on,
        32'h0,
        session.ts_recent,
        payload
    );
    frame.ip_offset = session.vlan_on ? 18 : 14;
    frame.tcp_offset = frame.ip_offset + 20;
    frame.payload_offset = frame.tcp_offset + (session.ts_on ? 32 : 20);
    frame.skip_range(0, 0);
    frame.earliest_cycle = mz_now();
    frame.context_text   = text;
    return frame;
  endfunction

  function void commit(int sid, int len);
    mz_model_session session = sessions[sid];
    session.snd_nxt += len;
    session.ip_id++;
    session.segment_ends.push_back(session.snd_nxt);
    committed_at[sid][session.snd_nxt] = mz_now();
    if (early_ack_valid[sid] && $signed(session.snd_nxt - early_ack[sid]) >= 0) begin
      early_ack_valid[sid] = 1'b0;
      if ($signed(early_ack[sid] - session.snd_una) > 0) acknowledge(sid, early_ack[sid]);
    end
  endfunction

  // Largest segment payload, held behind the ACK while anything is in flight
  localparam int unsigned ring_reserve = (mz_pkg::MaxMss > mz_pkg::MaxFirePayload) ?
      mz_pkg::MaxMss : mz_pkg::MaxFirePayload;

  function longint max_of(longint first, longint second);
    return (first > second) ? first : second;
  endfunction

  // Third duplicate ACK enters recovery, later ones each add a segment
  function void duplicate_ack(int sid);
    mz_model_session session = sessions[sid];
    longint flight = longint'(session.snd_nxt - session.snd_una);
    session.dup_acks++;
    if (session.in_recovery) session.cwnd += session.mss;
    else if (session.dup_acks == 3) begin
      session.ssthresh = max_of(flight / 2, 2 * longint'(session.mss));
      session.cwnd = session.ssthresh + 3 * longint'(session.mss);
      session.in_recovery = 1'b1;
      session.recover = session.snd_nxt;
      note($sformatf("session %0d: fast retransmit, cwnd %0d", sid, session.cwnd));
    end
    cwnd_history[sid].set(32'(session.cwnd));
  endfunction

  // A resend of snd_una outside recovery is a timeout
  function void resend_seen(int sid, logic [31:0] seq);
    mz_model_session session = sessions[sid];
    longint flight = longint'(session.snd_nxt - session.snd_una);
    resends_whole++;
    if (session.in_recovery || seq != session.snd_una || session.dup_acks >= 3) return;
    session.ssthresh = max_of(flight / 2, 2 * longint'(session.mss));
    session.cwnd = session.mss;
    session.acked_bytes = 0;
    cwnd_history[sid].set(32'(session.cwnd));
    note($sformatf("session %0d: timeout resend, ssthresh %0d", sid, session.ssthresh));
  endfunction

  // End of what the session has sent: a started message counts up to its bytes that left
  function logic [31:0] sent_end(int sid);
    for (int i = 0; i < sending[sid].size(); i++)
    if (sending[sid][i].sent < sending[sid][i].wire_len)
      return sending[sid][i].seq + 32'(sending[sid][i].sent);
    return sessions[sid].snd_nxt;
  endfunction

  // Record a descriptor that an ACK frees, with the tick from which it is seen at the latest
  // before lower-numbered sessions' frees are added. Frees of one session go one every
  // DescSeenStep cycles, also across ACKs handled together.
  function void free_descriptor(int sid, logic [31:0] segment_end, int index);
    mz_freed_descriptor entry = new();
    longint seen = mz_now() + AckSeenCycles + DescSeenStep * index;
    if (freed[sid].size() > 0 && freed[sid][$].seen_base + DescSeenStep > seen)
      seen = freed[sid][$].seen_base + DescSeenStep;
    entry.segment_end = segment_end;
    entry.committed = committed_at[sid].exists(segment_end) ? committed_at[sid][segment_end] :
        mz_now();
    entry.acked = mz_now();
    entry.seen_base = seen;
    committed_at[sid].delete(segment_end);
    freed[sid].push_back(entry);
    if (freed[sid].size() > FreedKept) void'(freed[sid].pop_front());
  endfunction

  function void acknowledge(int sid, logic [31:0] ack);
    mz_model_session session = sessions[sid];
    longint acked = longint'(ack - session.snd_una);
    int index = 0;

    // NewReno window by byte counting
    session.dup_acks = 0;
    if (session.in_recovery) begin
      if ($signed(ack - session.recover) >= 0) begin
        session.cwnd = session.ssthresh;
        session.in_recovery = 1'b0;
        session.acked_bytes = 0;
      end else begin
        session.cwnd -= acked;
        if (acked >= session.mss) session.cwnd += session.mss;
      end
    end else if (session.cwnd < session.ssthresh)
      session.cwnd += (acked < session.mss) ? acked : longint'(session.mss);
    else begin
      session.acked_bytes += acked;
      if (session.acked_bytes >= session.cwnd) begin
        session.acked_bytes -= session.cwnd;
        session.cwnd += session.mss;
      end
    end
    cwnd_history[sid].set(32'(session.cwnd));
    session.snd_una = ack;
    while (session.segment_ends.size() > 0 && $signed(
        session.segment_ends[0] - session.snd_una
    ) <= 0) begin
      acked_at[sid][session.segment_ends[0]] = mz_now();
      free_descriptor(sid, session.segment_ends[0], index++);
      void'(session.segment_ends.pop_front());
    end

    // Ring space ends at the ACK when nothing is in flight, and otherwise one
    // largest segment before it, never moving back. The model takes a started message's
    // numbers at its start, so only the bytes that have left count as in flight.
    if (session.snd_una == sent_end(sid)) session.ring_tail = session.snd_una;
    else if ($signed(ack - ring_reserve - session.ring_tail) > 0)
      session.ring_tail = ack - ring_reserve;
    una_history[sid].set(session.snd_una);
    tail_history[sid].set(session.ring_tail);
  endfunction

  // ---------------------------------------------------------------------------
  // Ticks and fires
  // ---------------------------------------------------------------------------

  function bit condition_met(mz_model_trigger trigger, longint price);
    case (trigger.cond)
      mz_pkg::COND_ANY: return 1'b1;
      mz_pkg::COND_LE: return price <= trigger.price;
      mz_pkg::COND_LT: return price < trigger.price;
      mz_pkg::COND_GE: return price >= trigger.price;
      mz_pkg::COND_GT: return price > trigger.price;
      mz_pkg::COND_EQ: return price == trigger.price;
      default: return 1'b0;
    endcase
  endfunction

  // Serial-number order of arming stamps
  function bit older(logic [23:0] first, logic [23:0] second);
    logic [23:0] distance = second - first;
    return distance != 0 && distance < 24'h800000;
  endfunction

  // The cycle lies where CTRL.enable = 0 holds the engine
  function bit disabled_at(longint cycle);
    foreach (disabled_from[i])
    if (cycle >= disabled_from[i] + EnableEffectCycles &&
          (disabled_until[i] < 0 || cycle <= disabled_until[i]))
      return 1'b1;
    return 1'b0;
  endfunction

  // A frame on the wire started while CTRL.enable was 0
  function void frame_seen(mz_frame frame);
    if (disabled_at(frame.first_valid_cycle))
      outcome_faults.push_back($sformatf(
                               "frame of %0d bytes started at cycle %0d while CTRL.enable was 0",
                               frame.size(),
                               frame.first_valid_cycle
                               ));
  endfunction

  function void tick(mz_tick tick_item);
    int hits[$];
    if (disabled_at(tick_item.last_beat_cycle))
      outcome_faults.push_back($sformatf(
                               "%s taken at cycle %0d while CTRL.enable was 0",
                               tick_item.describe(),
                               tick_item.last_beat_cycle
                               ));
    foreach (triggers[i]) begin
      mz_model_trigger trigger = triggers[i];
      if (trigger.armed && trigger.fires > 0 && trigger.instr == tick_item.instr &&
          trigger.side == tick_item.side && condition_met(
              trigger, tick_item.price
          )) begin
        int position = 0;
        while (position < hits.size() && older(
            triggers[hits[position]].stamp, trigger.stamp
        ))
        position++;
        hits.insert(position, i);
      end
    end
    note($sformatf("%s: %0d hits", tick_item.describe(), hits.size()));

    // Reserve every hit at once
    foreach (hits[i]) begin
      mz_model_trigger trigger = triggers[hits[i]];
      pending_fires[trigger.sid]++;
      engine_busy(trigger.sid);
      trigger.fires--;
      trigger.outstanding++;
      templates[trigger.tmpl].users++;
      if (trigger.fires == 0) begin
        trigger.armed = 1'b0;
        templates[trigger.tmpl].users--;
        unplace(hits[i]);
      end
    end
    foreach (hits[i]) fire(hits[i], tick_item);
  endfunction

  function mz_bytes_t ascii_decimal(longint unsigned value, int width);
    mz_bytes_t digits;
    repeat (width) digits.push_back(8'h30);
    for (int i = width - 1; i >= 0; i--) begin
      digits[i] = 8'h30 + 8'(value % 10);
      value = value / 10;
    end
    return digits;
  endfunction

  function longint unsigned tick_field(mz_tick tick_item, int field);
    case (field)
      0: return longint'(tick_item.instr);
      1: return longint'(tick_item.side);
      2: return tick_item.price;
      3: return tick_item.qty;
      4: return longint'(tick_item.feed_seq);
      5: return longint'(tick_item.feed_time);
      default: return 0;
    endcase
  endfunction

  // Time of day for a BCD field: seconds of the day and microseconds
  function void time_of_day(logic [79:0] ptp, output int seconds, output int micros);
    longint total = longint'(ptp[79:32]) + longint'(tod_offset);
    total = total % 86400;
    if (total < 0) total += 86400;
    seconds = int'(total);
    micros  = int'(ptp[31:0] / 1000);
  endfunction

  // Payload of a fire from its recipe and the PTP time of its patch cycle
  function mz_bytes_t fire_payload(mz_fire_recipe recipe, logic [79:0] ptp);
    mz_bytes_t payload = recipe.body;
    foreach (recipe.patches[i]) begin
      mz_model_patch patch = recipe.patches[i];
      case (patch.kind)
        mz_pkg::PATCH_BIN_CTR:
        mz_put_be(payload, patch.offset, patch.width, recipe.counters[patch.arg]);
        mz_pkg::PATCH_ASCII_CTR: begin
          mz_bytes_t digits = ascii_decimal(recipe.counters[patch.arg], patch.width);
          foreach (digits[j]) payload[patch.offset+j] = digits[j];
        end
        mz_pkg::PATCH_TICK_BIN:
        mz_put_be(payload, patch.offset, patch.width, tick_field(recipe.tick, patch.arg));
        mz_pkg::PATCH_BCD_TIME: begin
          int seconds;
          int micros;
          int digits  [12];
          time_of_day(ptp, seconds, micros);
          digits[0] = seconds / 36000;
          digits[1] = (seconds / 3600) % 10;
          digits[2] = (seconds % 3600) / 600;
          digits[3] = ((seconds % 3600) / 60) % 10;
          digits[4] = (seconds % 60) / 10;
          digits[5] = seconds % 10;
          for (int j = 0; j < 6; j++) digits[11-j] = (micros / (10 ** j)) % 10;
          for (int j = 0; j < 6; j++)
          payload[patch.offset+j] = 8'((digits[2*j] << 4) | digits[2*j+1]);
        end
        default: ;
      endcase
    end

    // Byte sums last, over the bytes as sent
    foreach (recipe.patches[i]) begin
      mz_model_patch patch = recipe.patches[i];
      if (patch.kind == mz_pkg::PATCH_SUM8) begin
        int sum = 0;
        mz_bytes_t digits;
        for (int j = patch.arg; j < patch.offset; j++) sum += payload[j];
        digits = ascii_decimal(sum % 256, 3);
        foreach (digits[j]) payload[patch.offset+j] = digits[j];
      end
    end
    if (recipe.mode != mz_pkg::MODE_TCP)
      payload = mz_tls_record(recipe.mode, recipe.key, recipe.iv, recipe.rec_seq, payload);
    return payload;
  endfunction

  function bit has_time_field(mz_fire_recipe recipe);
    foreach (recipe.patches[i]) if (recipe.patches[i].kind == mz_pkg::PATCH_BCD_TIME) return 1'b1;
    return 1'b0;
  endfunction

  function bit rate_take(mz_model_session session);
    if (session.rate_burst == 0) return 1'b1;
    if (session.rate_period != 0 && timer_tick != 0) begin
      longint period = longint'(session.rate_period) * timer_tick;
      longint refill = (mz_now() - session.rate_cycle) / period;
      if (refill > 0) begin
        session.rate_tokens += int'(refill);
        session.rate_cycle += refill * period;
        if (session.rate_tokens > session.rate_burst) session.rate_tokens = session.rate_burst;
      end
    end
    if (session.rate_tokens == 0) return 1'b0;
    session.rate_tokens--;
    return 1'b1;
  endfunction

  function void fire(int trg, mz_tick tick_item);
    mz_model_trigger trigger = triggers[trg];
    int sid = trigger.sid;
    mz_model_session session = sessions[sid];
    mz_model_fire item = new();
    string text = $sformatf("trigger %0d on %s", trg, tick_item.describe());

    // Checks at the hit
    if (!session.installed || trigger.generation != session.generation) begin
      if (trigger.armed) begin
        trigger.armed = 1'b0;
        templates[trigger.tmpl].users--;
        unplace(trg);
      end
      expect_refused(trg, sid, trigger.tmpl, 5, text);
      return;
    end
    if (open_outcomes) begin
      int kill = kill_state(sid, tick_item.last_beat_cycle);
      if (kill == 2) begin
        expect_refused(trg, sid, trigger.tmpl, 4, text);
        return;
      end
      if (kill == 1) item.hit_outcomes |= outcome_bit(mz_pkg::RSN_KILL);
      if (queue_full_possible(sid)) item.hit_outcomes |= outcome_bit(mz_pkg::RSN_QUEUE_FULL);
    end else if (kill_all || kill_mask[sid]) begin
      expect_refused(trg, sid, trigger.tmpl, 4, text);
      return;
    end else if (!rate_take(session)) begin
      expect_refused(trg, sid, trigger.tmpl, 3, text);
      return;
    end
    if (fire_queue_room[sid] == 0) begin
      expect_refused(trg, sid, trigger.tmpl, 7, text);
      return;
    end
    if (fire_queue_room[sid] > 0) fire_queue_room[sid]--;
    if (fire_stale[sid]) begin
      expect_refused(trg, sid, trigger.tmpl, 6, text);
      return;
    end

    // A fire goes ahead of a message not yet dispatched and behind one that started. Which
    // of the two a waiting message is, only the wire tells.
    item.trg = trg;
    item.sid = sid;
    item.tmpl = trigger.tmpl;
    item.spec = trigger.spec;
    item.generation = trigger.generation;
    item.tick = tick_item;
    item.order = hit_count++;
    // Among ACKs, kills and refill edges every fire waits for its event, which must give an
    // outcome the guide allows
    if (open_outcomes) begin
      item.open = 1'b1;
      open_fires++;
    end
    // Behind a started message the fire waits, unless the peer window blocks that message,
    // and at most 4 of a session or 6 of all sessions are held
    if (waiting[sid].size() == 0 && deferred[sid].size() == 0 && !item.open && message_open(
            sid
        ) && !message_window_blocked(
            sid
        )) begin
      if (held_behind(sid) >= HeldPerSession || held_behind() >= HeldInAll) begin
        expect_refused(trg, sid, trigger.tmpl, 7, {text, ", behind a full held queue"});
        return;
      end
      note($sformatf("fire of trigger %0d held behind the started message", trg));
      behind[sid].push_back(item);
      return;
    end
    if (waiting[sid].size() > 0 || deferred[sid].size() > 0 || item.open) begin
      note($sformatf("fire of trigger %0d waits for its place against a queued message", trg));
      deferred[sid].push_back(item);
      deferred_fires++;
      return;
    end
    fire_head(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Outcomes left to the wire
  // ---------------------------------------------------------------------------

  // Bit of an outcome in a set: bit 0 a whole frame, bit reason + 1 a refusal
  function int outcome_bit(int reason);
    return 1 << (reason + 1);
  endfunction

  function string outcome_names(int outcomes);
    string text = "";
    for (int bit_index = 0; bit_index < 10; bit_index++) begin
      if (!outcomes[bit_index]) continue;
      if (text != "") text = {text, ", "};
      if (bit_index == 0) text = {text, "FIRED"};
      else begin
        mz_pkg::refuse_reason_e reason = mz_pkg::refuse_reason_e'(bit_index - 1);
        text = {text, reason.name()};
      end
    end
    return (text == "") ? "none" : text;
  endfunction

  // Kill of a session at a tick: 0 off, 1 changing around the tick, 2 on and answered at least
  // 3 cycles before the tick's last beat, and so before every beat of its frame
  function int kill_state(int sid, longint tick_cycle);
    bit on = kill_all || kill_mask[sid];
    if (on && kill_answered[sid].values[$] == 1 &&
        kill_answered[sid].changed() <= tick_cycle - KillSeenCycles &&
        kill_issued[sid].changed() <= tick_cycle - KillSeenCycles)
      return 2;
    if (on || kill_issued[sid].held(
            1, tick_cycle, mz_now()
        ) || kill_answered[sid].held(
            1, tick_cycle, mz_now()
        ))
      return 1;
    return 0;
  endfunction

  // Tokens in the bucket at a cycle, with the refill edges counted from the install. A token
  // taken just ahead of an edge leaves -1 until that edge.
  function int tokens_at(mz_model_session session, longint at);
    longint period = longint'(session.rate_period) * timer_tick;
    longint count = session.rate_tokens;
    if (period > 0 && at > session.rate_cycle) count += (at - session.rate_cycle) / period;
    return (count > session.rate_burst) ? session.rate_burst : int'(count);
  endfunction

  // Rate outcomes of a hit: bit 0 a token may be there, bit RATE + 1 the bucket may be empty,
  // because the guide places each refill edge to within one timer tick
  function int rate_outcomes(mz_model_session session, longint at);
    int outcomes = 0;
    if (session.rate_burst == 0) return 1;
    if (tokens_at(session, at + timer_tick) > 0) outcomes |= 1;
    if (tokens_at(session, at - timer_tick) <= 0) outcomes |= outcome_bit(mz_pkg::RSN_RATE);
    return outcomes;
  endfunction

  // Count the edges up to a hit and take its token when the wire shows one was taken
  function void rate_apply(mz_model_session session, longint at, bit taken);
    longint period = longint'(session.rate_period) * timer_tick;
    if (session.rate_burst == 0) return;
    if (period > 0 && at > session.rate_cycle) begin
      longint refill = (at - session.rate_cycle) / period;
      session.rate_tokens = tokens_at(session, at);
      session.rate_cycle += refill * period;
    end
    if (taken) session.rate_tokens--;
  endfunction

  // Fires that may be held behind started messages fill the session's places or those of
  // all sessions. Every reserved fire of a session with a message counts, so the set is an
  // upper bound.
  function bit queue_full_possible(int sid);
    int held = 0;
    int all = 0;
    foreach (sessions[i]) begin
      int count = pending_fires[i] - ((i == sid) ? 1 : 0);
      if (count <= 0 || !(message_open(i) || waiting[i].size() > 0)) continue;
      all += count;
      if (i == sid) held = count;
    end
    return held >= HeldPerSession || all >= HeldInAll;
  endfunction

  // A fire passes the descriptor check while its session has at most the descriptors per
  // session less three in use, because three are kept for frames issued and not committed
  function bit desc_short(int in_use);
    return in_use > int'(mz_pkg::CfgDescPerSession) - 3;
  endfunction

  // Latest tick that surely sees a freed descriptor: its own bound, one cycle later for each
  // descriptor that a lower-numbered session frees up to then
  function longint desc_seen(int sid, mz_freed_descriptor entry);
    longint seen = entry.seen_base;
    for (int round = 0; round < 256; round++) begin
      longint later = entry.seen_base;
      for (int lower = 0; lower < sid; lower++) begin
        for (int i = freed[lower].size() - 1; i >= 0; i--) begin
          if (freed[lower][i].acked < entry.acked - DescSeenBack) break;
          if (freed[lower][i].acked <= seen) later++;
        end
      end
      if (later == seen) break;
      seen = later;
    end
    return seen;
  endfunction

  // Fewest descriptors in use at some cycle from a tick up to a fire's check. Only segments
  // that surely committed by then count, because frames issued and not committed, those
  // ahead of the fire included, use the three kept descriptors. An acknowledged segment can
  // be free from its ACK on.
  function int desc_in_use_low(int sid, longint tick_cycle, longint last);
    mz_model_session session = sessions[sid];
    longint points[$];
    int lowest = -1;
    points.push_back(tick_cycle);
    for (int i = 0; i < freed[sid].size(); i++)
    if (freed[sid][i].acked > tick_cycle && freed[sid][i].acked <= last)
      points.push_back(freed[sid][i].acked);
    foreach (points[p]) begin
      int in_use = 0;
      foreach (session.segment_ends[i]) begin
        logic [31:0] segment_end = session.segment_ends[i];
        if (!committed_at[sid].exists(segment_end) || committed_at[sid][segment_end] <= points[p])
          in_use++;
      end
      for (int i = 0; i < freed[sid].size(); i++)
      if (freed[sid][i].committed <= points[p] && freed[sid][i].acked > points[p]) in_use++;
      if (lowest < 0 || in_use < lowest) lowest = in_use;
    end
    return lowest;
  endfunction

  // Most descriptors in use that a fire's check can see: every segment that the model has
  // committed by the decision and not seen acknowledged, and every acknowledged one whose free
  // the tick does not surely see. Other sessions' frees delay a free by far less than one
  // for each descriptor of the build, where the search stops.
  function int desc_in_use_high(int sid, longint tick_cycle);
    int in_use = sessions[sid].segment_ends.size();
    for (int i = freed[sid].size() - 1; i >= 0; i--) begin
      if (freed[sid][i].seen_base + Sessions * mz_pkg::CfgDescPerSession < tick_cycle) break;
      if (desc_seen(sid, freed[sid][i]) > tick_cycle) in_use++;
    end
    return in_use;
  endfunction

  // Outcomes of the head checks for any state the session held between two cycles, and
  // later states up to a last one
  function int head_outcomes(int sid, int tmpl, longint tick_cycle, longint last);
    mz_model_session session = sessions[sid];
    int len = templates[tmpl].len + ((session.mode == mz_pkg::MODE_TCP) ? 0 : 22);
    logic [31:0] end_seq = session.snd_nxt + 32'(len);
    longint floor = longint'(session.cwnd_floor) * session.mss;
    longint ring = longint'(1) << session.ring_log2;
    longint first = tick_cycle - AckSeenCycles;
    logic [31:0] found[$];
    bit window_pass = 1'b0;
    bit window_fail = 1'b0;
    bit cwnd_pass = 1'b0;
    bit cwnd_fail = 1'b0;
    bit ring_pass = 1'b0;
    bit ring_fail = 1'b0;
    longint flight_low = -1;
    longint flight_high = -1;
    longint limit_low = -1;
    longint limit_high = -1;
    bit desc_pass;
    int outcomes = 0;

    // Window edges and ring tails from the ACK bound on
    window_edge[sid].during(first, last, found);
    foreach (found[i]) begin
      if ($signed(found[i] - end_seq) >= 0) window_pass = 1'b1;
      else window_fail = 1'b1;
    end
    found.delete();
    tail_history[sid].during(first, last, found);
    foreach (found[i]) begin
      if (longint'(end_seq - found[i]) <= ring) ring_pass = 1'b1;
      else ring_fail = 1'b1;
    end
    if (found.size() == 0) ring_pass = 1'b1;

    // Congestion and descriptors from every state held
    found.delete();
    una_history[sid].during(0, last, found);
    if (found.size() == 0) found.push_back(session.snd_una);
    foreach (found[i]) begin
      longint flight = longint'(end_seq - found[i]);
      if (flight_low < 0 || flight < flight_low) flight_low = flight;
      if (flight > flight_high) flight_high = flight;
    end
    found.delete();
    cwnd_history[sid].during(0, last, found);
    if (found.size() == 0) found.push_back(32'(session.cwnd));
    foreach (found[i]) begin
      longint limit = (longint'(found[i]) > floor) ? longint'(found[i]) : floor;
      if (limit_low < 0 || limit < limit_low) limit_low = limit;
      if (limit > limit_high) limit_high = limit;
    end
    cwnd_pass = flight_low <= limit_high;
    cwnd_fail = flight_high > limit_low;
    desc_pass = !desc_short(desc_in_use_low(sid, tick_cycle, last));

    // Any check that can fail may give the reason, because a message that the wire shows
    // only later can change which check comes first
    if (window_fail) outcomes |= outcome_bit(mz_pkg::RSN_PEER_WINDOW);
    if (cwnd_fail) outcomes |= outcome_bit(mz_pkg::RSN_CWND);
    if (ring_fail) outcomes |= outcome_bit(mz_pkg::RSN_RING);
    if (desc_short(desc_in_use_high(sid, tick_cycle))) outcomes |= outcome_bit(mz_pkg::RSN_DESC);
    if (window_pass && cwnd_pass && ring_pass && desc_pass) outcomes |= 1;
    return outcomes;
  endfunction

  // Outcomes the guide allows an open fire that the wire decides by a cycle
  function int allowed_outcomes(mz_model_fire item, longint at);
    mz_model_session session = sessions[item.sid];
    longint tick_cycle = item.tick.last_beat_cycle;
    int outcomes = item.hit_outcomes;
    if (!session.installed || item.generation != session.generation)
      return outcome_bit(mz_pkg::RSN_SESSION);
    outcomes |= head_outcomes(item.sid, item.tmpl, tick_cycle, at);
    // An empty bucket refuses before every later check
    begin
      int rate = rate_outcomes(session, tick_cycle);
      if (!rate[0]) outcomes = outcome_bit(mz_pkg::RSN_RATE) | (outcomes & item.hit_outcomes);
      else outcomes |= rate & ~1;
    end
    if (kill_all || kill_mask[item.sid] || kill_issued[item.sid].held(
            1, tick_cycle, at
        ) || kill_answered[item.sid].held(
            1, tick_cycle, at
        ))
      outcomes |= outcome_bit(mz_pkg::RSN_KILL);
    if (at - tick_cycle > longint'(fire_wait_limit)) outcomes |= outcome_bit(mz_pkg::RSN_STALE);
    return outcomes;
  endfunction

  // An aborted frame of the session waits at the scoreboard
  function bit aborted_frame_waiting(int sid);
    foreach (env.scoreboard.pending_frames[i]) begin
      mz_frame   frame = env.scoreboard.pending_frames[i];
      mz_segment segment;
      if (!frame.aborted || frame.abort_cause != "tuser") continue;
      segment = mz_parse_frame(frame.data);
      if (env.scoreboard.session_of(segment) == sid) return 1'b1;
      if (!segment.tuple_valid && env.scoreboard.session_by_mac(frame) == sid) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void expect_refused_among(int trg, int sid, int tmpl, int reasons, string text);
    expect_refused(trg, sid, tmpl, 0, text);
    events[$].care[0][39:36] = '0;
    events[$].reason_set = reasons;
    events[$].context_text =
        $sformatf("REFUSED of trigger %0d with one of %s: %s", trg, outcome_names(reasons), text);
  endfunction

  // Settle an open fire with the outcome its event showed: -1 FIRED, or the refusal reason
  function void decide_open(mz_model_fire item, int seen, int allowed);
    string text = $sformatf("trigger %0d on %s", item.trg, item.tick.describe());
    if (!allowed[seen+1])
      outcome_faults.push_back($sformatf(
                               "%s: the engine gave %s where the guide allows %s",
                               text,
                               outcome_names(
                                   outcome_bit(seen)
                               ),
                               outcome_names(
                                   allowed
                               )
                               ));
    // Every hit that passes the session and kill checks takes a token, and a kill that the
    // open fires meet is one settled before the hit (the random test keeps kill races off
    // sessions with a bucket)
    rate_apply(sessions[item.sid], item.tick.last_beat_cycle,
               !(seen inside {mz_pkg::RSN_RATE, mz_pkg::RSN_KILL, mz_pkg::RSN_SESSION}));
    fire_head(item, seen);
  endfunction

  // First check at the head of the session that fails, or -1
  function int head_reason(int sid, int tmpl);
    mz_model_session session = sessions[sid];
    mz_model_template entry = templates[tmpl];
    int len = entry.len + ((session.mode == mz_pkg::MODE_TCP) ? 0 : 22);
    logic [31:0] outstanding = session.snd_nxt - session.snd_una;
    longint in_flight = longint'(outstanding) + len;
    longint floor = longint'(session.cwnd_floor) * session.mss;
    if (in_flight > (longint'(session.peer_wnd) << session.peer_wscale)) return 0;
    if (in_flight > ((session.cwnd > floor) ? session.cwnd : floor)) return 1;
    if (longint'(session.snd_nxt - session.ring_tail) + len > (longint'(1) << session.ring_log2))
      return 2;
    if (session.segment_ends.size() + session.desc_unseen > DescForCheck) return 8;
    return -1;
  endfunction

  // A fire at the head of its session. An open fire comes with the outcome its event showed:
  // -1 FIRED, or a refusal reason.
  function void fire_head(mz_model_fire item, int decided = -2);
    int trg = item.trg;
    mz_tick tick_item = item.tick;
    int sid = item.sid;
    int tmpl = item.tmpl;
    mz_model_session session = sessions[sid];
    mz_model_template entry = templates[tmpl];
    mz_fire_recipe recipe;
    mz_expect_frame frame;
    mz_bytes_t payload;
    int len;
    int reason = -1;
    string text = $sformatf("trigger %0d on %s", trg, tick_item.describe());

    // A handback or reinstall since the hit
    if (decided <= -2 && (!session.installed || item.generation != session.generation) ||
        decided == mz_pkg::RSN_SESSION) begin
      expect_refused(trg, sid, tmpl, 5, text);
      return;
    end

    // While the engine is held the fire waits, behind any fire of its session that waits
    // already. A fire that the wire shows comes back with -3.
    if (decided == -2 && (engine_held() || disabled_held[sid].size() > 0)) begin
      note($sformatf("fire of trigger %0d waits while CTRL.enable is 0", trg));
      disabled_held[sid].push_back(item);
      return;
    end
    if (decided == -3) decided = -2;

    // Checks at the head of the session
    len = entry.len + ((session.mode == mz_pkg::MODE_TCP) ? 0 : 22);
    reason = head_reason(sid, tmpl);
    if (decided != -2) reason = decided;

    recipe = new();
    recipe.body = entry.body;
    recipe.patches = entry.patches;
    recipe.counters = session.counters;
    recipe.tick = tick_item;
    recipe.mode = session.mode;
    recipe.key = session.key;
    recipe.iv = session.iv;
    recipe.rec_seq = session.rec_seq;
    payload = fire_payload(recipe, ptp_at(mz_now()));
    frame =
        data_frame(sid, mz_expect_frame::KIND_FIRE, trg, payload, TcpFlagAck | TcpFlagPsh, text);
    frame.recipe = recipe;
    frame.timed = has_time_field(recipe);
    frame.earliest_cycle = tick_item.last_beat_cycle;
    frame.fire = item;

    if (reason >= 0) begin
      // Behind a started message that the peer window holds, the fire is refused at
      // once and never starts a frame (fires and messages meet only at boundaries). The
      // wire tells whether a refusal that the guide allows with or without a frame had one.
      bit framed = item.spec == mz_pkg::SPEC_HEADER && !(reason == 0 && message_open(sid));
      // The event can come before the aborted frame ends, so a refusal that the event
      // decides expects a frame only if the wire shows one. A kill read again up to the
      // checksum beat can also end a spec=none frame that started.
      if (decided >= 0) framed = item.spec == mz_pkg::SPEC_HEADER || decided == mz_pkg::RSN_KILL;
      if (framed) begin
        frame.abort = 1'b1;
        frame.abort_by_bytes = 56;
        frame.optional = decided >= 0 && !aborted_frame_waiting(sid);
        frames.push_back(frame);
      end
      expect_refused(trg, sid, tmpl, reason, text);
      return;
    end

    // A kill seen before the checksum beat refuses a fire that passed every other check
    if (decided == -2 && item.spec == mz_pkg::SPEC_HEADER && late_kill_beat[sid] >= 0) begin
      frame.abort = 1'b1;
      frame.abort_by_bytes = 8 * (late_kill_beat[sid] + 1);
      frames.push_back(frame);
      expect_refused(trg, sid, tmpl, 4, {text, ", killed on the wire"});
      return;
    end

    expect_fired(trg, sid, tmpl, (session.mode == mz_pkg::MODE_TCP) ? 0 : session.rec_seq,
                 session.snd_nxt, len, text);
    frames.push_back(frame);
    commit(sid, len);
    if (session.mode != mz_pkg::MODE_TCP) session.rec_seq++;
    foreach (entry.patches[i]) begin
      mz_model_patch patch = entry.patches[i];
      bit seen = 1'b0;
      if (patch.kind != mz_pkg::PATCH_BIN_CTR && patch.kind != mz_pkg::PATCH_ASCII_CTR) continue;
      for (int j = 0; j < i; j++) begin
        if ((entry.patches[j].kind == mz_pkg::PATCH_BIN_CTR ||
             entry.patches[j].kind == mz_pkg::PATCH_ASCII_CTR) && entry.patches[j].arg == patch.arg)
          seen = 1'b1;
      end
      if (!seen) session.counters[patch.arg]++;
    end
    note($sformatf("fire trigger %0d seq=0x%08x len=%0d", trg, frame.seq, len));
  endfunction

  // ---------------------------------------------------------------------------
  // Received frames
  // ---------------------------------------------------------------------------

  // Beats field of an RX or RX_RAW head, which stops at 255
  function logic [7:0] event_beats(int bytes);
    int beats = 1 + (bytes + 15) / 16;
    return (beats > 255) ? 8'd255 : 8'(beats);
  endfunction

  function void rx_frame(mz_frame frame);
    mz_segment segment;
    int sid = -1;
    mz_model_session session;
    if (frame.error) return;
    // The session table takes the frame, so no start decision keeps its idle time
    engine_busy();
    segment = mz_parse_frame(frame.data);
    if (!segment.valid || !segment.ip_sum_ok || !segment.tcp_sum_ok) begin
      if (segment.valid) return;
    end
    if (segment.valid) begin
      foreach (sessions[i]) begin
        if (sessions[i].installed && sessions[i].src_ip == segment.dst_ip &&
            sessions[i].dst_ip == segment.src_ip && sessions[i].src_port == segment.dst_port &&
            sessions[i].dst_port == segment.src_port)
          sid = i;
      end
    end

    // Ignore frames of a session that is being handed back
    if (sid < 0 && segment.valid) begin
      foreach (sessions[i]) begin
        if (stopping[i] && sessions[i].src_ip == segment.dst_ip &&
            sessions[i].dst_ip == segment.src_ip && sessions[i].src_port == segment.dst_port &&
            sessions[i].dst_port == segment.src_port) begin
          note($sformatf("frame of session %0d after its stop not taken", i));
          return;
        end
      end
    end

    // Frames of no session go to the host whole
    if (sid < 0) begin
      mz_expect_event item = new();
      logic [127:0] head = '0;
      logic [127:0] care = '0;
      head[7:0]   = 8'h05;
      head[15:8]  = event_beats(frame.size());
      head[47:32] = 16'(frame.size());
      care[15:0]  = '1;
      care[47:32] = '1;
      item.etype  = mz_pkg::EVT_RX_RAW;
      item.beats.push_back(head);
      item.care.push_back(care);
      item.payload = frame.data;
      item.key = 0;
      item.context_text = $sformatf("RX_RAW of %0d bytes", frame.size());
      events.push_back(item);
      return;
    end
    session = sessions[sid];

    // RST inside the receive window hands the session back
    if ((segment.flags & TcpFlagRst) != 0) begin
      longint unsigned offset = longint'(segment.seq - session.rcv_nxt);
      if (offset < (longint'(session.rcv_wnd) << session.own_wscale)) begin
        start_messages(sid);
        hand_back(sid, 1, mz_now());
      end
      return;
    end
    if ((segment.flags & TcpFlagAck) != 0) begin
      if (segment.ack == session.snd_una && segment.payload.size() == 0 &&
          segment.window == session.peer_wnd && session.snd_nxt != session.snd_una)
        duplicate_ack(sid);
      if ($signed(segment.ack - session.snd_una) > 0 && $signed(session.snd_nxt - segment.ack) >= 0)
        acknowledge(sid, segment.ack);
      else if ($signed(segment.ack - session.snd_nxt) > 0) begin
        // The test has not yet told the model about the frames past snd_nxt that this covers.
        // Take what the model has sent at once, so that a held message can start behind it.
        if (session.snd_nxt != session.snd_una) acknowledge(sid, session.snd_nxt);
        early_ack[sid] = segment.ack;
        early_ack_valid[sid] = 1'b1;
      end
      session.peer_wnd = segment.window;
      // The edge the peer gave, even for an ACK of frames the model has not predicted yet
      window_edge[sid].set(segment.ack + (32'(segment.window) << session.peer_wscale));
    end
    if (segment.seq == session.rcv_nxt && segment.ts_present) begin
      session.ts_recent = segment.ts_val;
      ts_recent_history[sid].set(segment.ts_val);
    end
    // Payload without event room is dropped unacknowledged, and a FIN with it
    if (segment.payload.size() > 0 && segment.seq == session.rcv_nxt && rx_no_room[sid]) begin
      note($sformatf("RX of %0d bytes on session %0d dropped for room", segment.payload.size(), sid
           ));
      return;
    end
    if (segment.payload.size() > 0 && segment.seq == session.rcv_nxt) begin
      mz_expect_event item = new();
      logic [127:0] head = '0;
      logic [127:0] care = '0;
      head[7:0]   = 8'h04;
      head[15:8]  = event_beats(segment.payload.size());
      head[21:16] = 6'(sid);
      head[31:24] = segment.flags;
      head[47:32] = 16'(segment.payload.size());
      head[79:48] = segment.seq;
      care[79:0]  = '1;
      item.etype  = mz_pkg::EVT_RX;
      item.beats.push_back(head);
      item.care.push_back(care);
      item.payload = segment.payload;
      item.key = sid;
      item.context_text = $sformatf("RX of %0d bytes on session %0d", segment.payload.size(), sid);
      events.push_back(item);
      session.rcv_nxt += segment.payload.size();
      rcv_nxt_history[sid].set(session.rcv_nxt);
    end
    if ((segment.flags & TcpFlagFin) != 0 && segment.seq + segment.payload.size() == session.rcv_nxt)
    begin
      start_messages(sid);
      expect_handback(sid, 2, 0);
    end
  endfunction

  // A completion arrived; its send no longer holds a queue place
  function void done_reported(logic [15:0] tag);
    foreach (host_pending[i]) begin
      int index = 0;
      while (index < host_pending[i].size()) begin
        if (host_pending[i][index] == int'(tag)) host_pending[i].delete(index);
        else index++;
      end
    end
  endfunction

  // The engine dropped an in-order payload for lack of event room: take back its RX event
  function void rx_retract(int sid, logic [31:0] seq);
    int index = 0;
    while (index < events.size()) begin
      if (events[index].etype == mz_pkg::EVT_RX && events[index].key == sid &&
          events[index].beats[0][79:48] == seq) begin
        events.delete(index);
        break;
      end
      index++;
    end
    sessions[sid].rcv_nxt = seq;
    rcv_nxt_history[sid].set(seq);
  endfunction

  // Forget the completion of a command whose outcome a test checks itself
  function void forget_done(logic [15:0] tag);
    int index = 0;
    while (index < events.size()) begin
      if (events[index].etype == mz_pkg::EVT_DONE && events[index].key == int'(tag))
        events.delete(index);
      else index++;
    end
  endfunction

  // Forget the expected frames of a session that a handback cut off
  function void drop_expected(int sid);
    int index = 0;
    while (index < frames.size()) begin
      if (frames[index].sid == sid) frames.delete(index);
      else index++;
    end
  endfunction

  // Sequence state of a session, for the tests
  function logic [31:0] snd_nxt_of(int sid);
    return sessions[sid].snd_nxt;
  endfunction
endclass
