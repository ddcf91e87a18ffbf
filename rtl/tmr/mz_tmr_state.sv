// Per-session timer state and its update pipeline

module mz_tmr_state
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_cfg_if.dst cfg,
    input tmr_time_t now,

    input logic inst_valid,
    input tmr_inst_t inst_head,
    output logic inst_take,
    input logic ack_valid,
    input tmr_ack_t ack_head,
    output logic ack_take,
    input logic commit_valid,
    input tmr_commit_t commit_head,
    output logic commit_take,
    input seq_t fact_snd_una,
    input logic [WndW-1:0] fact_peer_wnd,
    input seq_t fact_snd_nxt,
    input logic err_valid,
    input sid_t err_sid,
    output logic err_take,
    input logic visit_valid,
    input sid_t visit_sid,
    output logic visit_take,
    input logic [CfgSessions-1:0] hold,
    input logic [CfgSessions-1:0] low_block,
    output logic [CfgSessions-1:0] busy,
    output logic pass_valid,
    output sid_t pass_sid,

    input logic tmr_room,
    input logic tmr_full,
    input logic rtx_room,
    input logic rtx_full,
    output logic tmr_push,
    output tmr_req_t tmr_push_data,
    output logic rtx_push,
    output rtx_req_t rtx_push_data,

    output logic cwnd_valid,
    output sid_t cwnd_sid,
    output logic [31:0] cwnd
);
  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned IdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned StateW = $bits(tmr_state_t);

  typedef logic [IdxW-1:0] idx_t;

  // Register the settings, which change only between sessions
  tmr_cfg_t set;

  always_ff @(posedge clk) begin
    set.rto_init <= cfg.rto_init;
    set.rto_min <= cfg.rto_min;
    set.rto_max <= cfg.rto_max;
    set.retry_limit <= cfg.retry_limit;
    set.delack <= cfg.delack;
    set.keepalive_idle <= cfg.keepalive_idle;
    set.keepalive_intvl <= cfg.keepalive_intvl;
    set.keepalive_probes <= cfg.keepalive_probes;
    set.persist <= cfg.persist;
  end

  // Decisions carried from the decision stage to the write
  typedef struct packed {
    logic write;
    logic visit;
    sid_t sid;
    tmr_time_t now;
    tmr_state_t st;
    logic cc_take;
    logic cwnd_changed;
    logic rtt_take;
    logic rto_reset;
    arm_e rtx_arm;
    logic [31:0] rto_backoff;
    arm_e persist_arm;
    logic [31:0] persist_backoff;
    logic [31:0] persist_start;
    arm_e delack_arm;
    logic tmr_push;
    tmr_req_t tmr_req;
    logic rtx_push;
    rtx_req_t rtx_req;
    logic ka_now;
    logic ka_aged;
  } carry_t;

  // ---------------------------------------------------------------------------
  // State RAM and its clearing sweep
  // ---------------------------------------------------------------------------

  logic init_busy;
  idx_t init_addr;
  logic ram_re;
  idx_t ram_raddr;
  logic [StateW-1:0] ram_rdata;
  logic ram_we;
  idx_t ram_waddr;
  logic [StateW-1:0] ram_wdata;
  logic pipe_we;
  logic c8_valid;
  // The arithmetic controls end at stage 6 and are left for synthesis to trim
  /* verilator lint_off UNUSEDSIGNAL */
  carry_t c8;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (rst) begin
      init_busy <= 1'b1;
      init_addr <= '0;
      init_done <= 1'b0;
    end else if (init_busy) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == idx_t'(Sessions - 1)) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign ram_we = init_busy || pipe_we;
  assign ram_waddr = init_busy ? init_addr : idx_t'(c8.sid);
  assign ram_wdata = init_busy ? '0 : StateW'(c8.st);

  mz_ram_1r1w #(
      .Depth(Sessions),
      .Width(StateW)
  ) u_ram (
      .clk(clk),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: pick one operation whose session is not in the pipeline
  // ---------------------------------------------------------------------------

  // An operation writes its session's word ten cycles after the pick. One
  // on a session still in flight waits, so no stage needs a bypass.

  logic issued_valid;
  tmr_op_t issued_op;
  logic issued_install;
  logic s1_valid;
  tmr_op_t s1_op;
  logic s1_install;
  logic [Sessions-1:0] busy_wide;
  logic inst_ok;
  logic ack_ok;
  logic commit_ok;
  logic err_ok;
  logic visit_ok;
  logic issue;
  tmr_op_t op0;

  // A session is busy from the read until its write. The session just read
  // is held as well, from a one-hot register of the pick, so every source
  // tests registered bits and the read address stays off the take path.
  logic [Sessions-1:0] issued_hot;
  logic [Sessions-1:0] held_narrow;
  logic [Sessions-1:0] held_wide;

  assign held_narrow = busy | issued_hot;
  assign held_wide = busy_wide | issued_hot;

  // Acknowledgments and DDR errors may queue a request that must not be
  // dropped, so they enter only while every operation ahead can still push
  assign inst_ok = inst_valid && !held_wide[idx_t'(inst_head.sid)];
  assign ack_ok = ack_valid && !held_narrow[idx_t'(ack_head.sid)] && tmr_room && rtx_room;
  assign commit_ok = commit_valid && !held_narrow[idx_t'(commit_head.sid)];
  assign err_ok = err_valid && !held_wide[idx_t'(err_sid)] && tmr_room;
  assign visit_ok = visit_valid && !held_wide[idx_t'(visit_sid)];

  // Records of segment facts and commits go ahead of a DDR error or a visit
  // of their session. A DDR error or visit that has lost its session to a
  // record, or a cycle to a record of another session, takes its turn ahead
  // of the records, unless a record of its session has already waited behind
  // such a turn or carries a RST. Every record then waits for at most one
  // turn, and a visit or DDR error for at most a few records.
  logic err_turn;
  logic visit_turn;
  logic err_first;
  logic visit_first;
  logic low_first;

  // A turn is tested from registers only, because it gates every take. The
  // operation just picked is compared in the cycle of the pick, and a turn
  // ends with its own take, when its session may change.
  logic err_picked;
  logic visit_picked;

  always_ff @(posedge clk) begin
    if (rst) begin
      err_picked   <= 1'b0;
      visit_picked <= 1'b0;
    end else begin
      err_picked   <= issue && idx_t'(op0.sid) == idx_t'(err_sid);
      visit_picked <= issue && idx_t'(op0.sid) == idx_t'(visit_sid);
    end
  end

  assign err_first = err_valid && err_turn && tmr_room && !busy_wide[idx_t'(err_sid)] &&
      !err_picked && !low_block[idx_t'(err_sid)];
  assign visit_first = visit_valid && visit_turn && !busy_wide[idx_t'(visit_sid)] &&
      !visit_picked && !low_block[idx_t'(visit_sid)];
  assign low_first = err_first || visit_first;

  assign inst_take = init_done && inst_ok;
  assign ack_take = init_done && !inst_ok && !low_first && ack_ok;
  assign commit_take = init_done && !inst_ok && !low_first && !ack_ok && commit_ok;
  assign err_take = init_done && !inst_ok &&
      (err_first || (!visit_first && !ack_ok && !commit_ok && err_ok));
  assign visit_take = init_done && !inst_ok && !err_first &&
      (visit_first || (!ack_ok && !commit_ok && !err_ok && visit_ok));
  assign issue = inst_take || ack_take || commit_take || err_take || visit_take;

  always_comb begin
    op0 = '0;
    op0.now = now;
    op0.inst = inst_head;
    op0.ack = ack_head;
    op0.commit = commit_head;
    if (inst_ok) begin
      op0.kind = TMR_OP_INSTALL;
      op0.sid  = inst_head.sid;
    end else if (err_first) begin
      op0.kind = TMR_OP_DDR_ERR;
      op0.sid  = err_sid;
    end else if (visit_first) begin
      op0.kind = TMR_OP_VISIT;
      op0.sid  = visit_sid;
    end else if (ack_ok) begin
      op0.kind = TMR_OP_ACK;
      op0.sid  = ack_head.sid;
    end else if (commit_ok) begin
      op0.kind = TMR_OP_COMMIT;
      op0.sid  = commit_head.sid;
    end else if (err_ok) begin
      op0.kind = TMR_OP_DDR_ERR;
      op0.sid  = err_sid;
    end else begin
      op0.kind = TMR_OP_VISIT;
      op0.sid  = visit_sid;
    end
  end

  // Register the pick, so the arbiter does not drive the RAM address pins
  always_ff @(posedge clk) begin
    if (rst) begin
      issued_valid <= 1'b0;
    end else begin
      issued_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    issued_op <= op0;
    issued_install <= inst_ok;
  end

  assign ram_re = issued_valid;
  assign ram_raddr = idx_t'(issued_op.sid);

  // Mark a session from the read until its write
  logic [Sessions-1:0] pick_hot;
  logic [Sessions-1:0] busy_clear;

  always_comb begin
    for (int s = 0; s < Sessions; s++) begin
      pick_hot[s]   = issue && idx_t'(op0.sid) == idx_t'(s);
      busy_clear[s] = c8_valid && idx_t'(c8.sid) == idx_t'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      issued_hot <= '0;
    end else begin
      issued_hot <= pick_hot;
    end
  end

  // The record picker sees a session free one cycle after its write, so
  // installs, DDR errors and visits are held for that cycle as well. Every
  // source then finds the session free in the same cycle, and the order
  // below decides.
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      busy_wide <= '0;
    end else begin
      busy <= issued_hot | (busy & ~busy_clear);
      busy_wide <= issued_hot | busy;
    end
  end

  // Report operations other than records a cycle after the read, which a
  // waiting record of their session counts as its one turn. The session is
  // busy until long after, and the register keeps the read address off the
  // record picker.
  logic record_issued;

  assign record_issued = issued_valid &&
      (issued_op.kind == TMR_OP_ACK || issued_op.kind == TMR_OP_COMMIT);

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_valid <= 1'b0;
    end else begin
      pass_valid <= issued_valid && !record_issued;
    end
  end

  always_ff @(posedge clk) begin
    pass_sid <= issued_op.sid;
  end

  // Give a DDR error or visit its turn once a record has gone ahead of it
  logic err_lost;
  logic visit_lost;

  always_ff @(posedge clk) begin
    if (rst) begin
      err_lost   <= 1'b0;
      visit_lost <= 1'b0;
      err_turn   <= 1'b0;
      visit_turn <= 1'b0;
    end else begin
      err_lost   <= err_ok && !err_take;
      visit_lost <= visit_ok && !visit_take;
      if (!err_valid || err_take) begin
        err_turn <= 1'b0;
      end else if (record_issued && (err_lost || idx_t'(issued_op.sid) == idx_t'(err_sid))) begin
        err_turn <= 1'b1;
      end
      if (!visit_valid || visit_take) begin
        visit_turn <= 1'b0;
      end else if (record_issued &&
                   (visit_lost || idx_t'(issued_op.sid) == idx_t'(visit_sid))) begin
        visit_turn <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: current state and first-level differences
  // ---------------------------------------------------------------------------

  logic rd_valid;
  tmr_op_t rd_op;
  logic rd_install;
  tmr_state_t s1_cur;
  tmr_state_t s1_word;
  tmr_state_t fresh;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_valid <= 1'b0;
      s1_valid <= 1'b0;
    end else begin
      rd_valid <= issued_valid;
      s1_valid <= rd_valid;
    end
  end

  // Register the RAM read data before any arithmetic, because the macro
  // delivers it late in the cycle
  always_ff @(posedge clk) begin
    rd_op <= issued_op;
    rd_install <= issued_install;
    s1_op <= rd_op;
    s1_op.ack.snd_una <= fact_snd_una;
    s1_op.ack.peer_wnd <= fact_peer_wnd;
    s1_op.commit.snd_nxt <= fact_snd_nxt;
    s1_install <= rd_install;
    s1_word <= tmr_state_t'(ram_rdata);
  end

  // Build a new session word at install; a handback clears it
  always_comb begin
    fresh = '0;
    if (s1_op.inst.active) begin
      fresh.active = 1'b1;
      fresh.mss = s1_op.inst.mss;
      fresh.floor = s1_op.inst.floor;
      fresh.snd_una = s1_op.inst.snd_nxt;
      fresh.snd_nxt = s1_op.inst.snd_nxt;
      fresh.short_wnd = s1_op.inst.short_wnd;
      fresh.cwnd = s1_op.inst.cwnd_init;
      fresh.ssthresh = '1;
      fresh.rto = set.rto_init;
      fresh.rto_cur = set.rto_init;
      fresh.ka_start = s1_op.now;
    end
  end

  assign s1_cur = s1_install ? fresh : s1_word;

  logic s2_valid;
  // The install fields are taken at stage 1 only
  /* verilator lint_off UNUSEDSIGNAL */
  tmr_op_t s2_op;
  /* verilator lint_on UNUSEDSIGNAL */
  tmr_state_t s2_cur;
  logic [31:0] s2_acked;
  logic s2_past_recover;
  logic s2_past_timed;
  logic s2_all_acked;
  logic [31:0] s2_flight;
  tmr_time_t s2_sample;
  logic s2_rtx_due;
  logic s2_persist_due;
  logic s2_delack_due;
  tmr_time_t s2_ka_age;
  tmr_time_t s2_ka_limit;
  logic s2_cwnd_lt_ssthresh;
  logic [31:0] s2_rto_backoff;
  logic [31:0] s2_persist_backoff;
  logic [31:0] s2_persist_start;
  logic s2_retries_out;
  logic s2_probes_out;
  logic s2_short_wnd;
  logic s2_hold;
  logic [3:0] s2_dup_sum;
  logic [StepW-1:0] s2_step;
  logic [3:0] step_segs;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_op <= s1_op;
    s2_cur <= s1_cur;
    // Subtract from both words and pick afterwards, so the install pick
    // does not wait in front of the carry chain
    s2_acked <= s1_install ? s1_op.ack.snd_una - fresh.snd_una : s1_op.ack.snd_una - s1_word.snd_una;
    s2_past_recover <= serial_ge(s1_op.ack.snd_una, s1_cur.recover);
    s2_past_timed <= serial_ge(s1_op.ack.snd_una, s1_cur.timed_end);
    s2_all_acked <= s1_op.ack.snd_una == s1_cur.snd_nxt;
    s2_flight <= s1_install ? fresh.snd_nxt - fresh.snd_una : s1_word.snd_nxt - s1_word.snd_una;
    s2_sample <= s1_install ? s1_op.now - fresh.timed_start : s1_op.now - s1_word.timed_start;
    s2_rtx_due <= serial_ge(s1_op.now, s1_cur.rtx_deadline);
    s2_persist_due <= serial_ge(s1_op.now, s1_cur.persist_deadline);
    s2_delack_due <= serial_ge(s1_op.now, s1_cur.delack_deadline);
    s2_ka_age <= s1_install ? s1_op.now - fresh.ka_start : s1_op.now - s1_word.ka_start;
    // Pick the keepalive limit a stage ahead of its compare
    s2_ka_limit <= (s1_cur.ka_probes == '0) ? set.keepalive_idle : set.keepalive_intvl;
    s2_cwnd_lt_ssthresh <= s1_cur.cwnd < s1_cur.ssthresh;
    s2_rto_backoff <= ({s1_cur.rto_cur, 1'b0} > {1'b0, set.rto_max}) ?
        set.rto_max : {s1_cur.rto_cur[30:0], 1'b0};
    s2_persist_backoff <= ({s1_cur.persist_intvl, 1'b0} > {1'b0, set.rto_max}) ?
        set.rto_max : {s1_cur.persist_intvl[30:0], 1'b0};
    s2_persist_start <= (s1_cur.persist_intvl == '0) ? set.persist : s1_cur.persist_intvl;
    s2_retries_out <= ({1'b0, s1_cur.backoff} + 1'b1) >= {1'b0, set.retry_limit};
    s2_probes_out <= s1_cur.ka_probes >= set.keepalive_probes;
    s2_short_wnd <= s1_op.ack.peer_wnd < WndW'(s1_cur.mss);
    s2_hold <= hold[idx_t'(s1_op.sid)];
    s2_dup_sum <= 4'(s1_word.dup_count) + 4'(s1_op.ack.dups);
    s2_step <= StepW'(s1_word.mss) * StepW'(step_segs);
  end

  // Segments per congestion step: one for each merged advance, each
  // duplicate in recovery, or the three duplicates and any past them at a
  // fast retransmit
  always_comb begin
    if (s1_op.ack.una_valid) begin
      step_segs = 4'(s1_op.ack.advances);
    end else if (s1_word.in_recovery) begin
      step_segs = 4'(s1_op.ack.dups);
    end else begin
      step_segs = 4'(s1_word.dup_count) + 4'(s1_op.ack.dups);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: decisions
  // ---------------------------------------------------------------------------

  carry_t d2;
  cc_action_e cc_action;
  logic new_data;
  logic idle_after;
  logic ka_due;
  logic rto_due;

  assign new_data = s2_op.ack.una_valid && s2_acked != '0 && !s2_acked[31];
  assign ka_due = set.keepalive_idle != '0 && s2_ka_age >= s2_ka_limit;
  assign rto_due = s2_cur.rtx_armed && s2_rtx_due;
  assign idle_after = new_data ? s2_all_acked : (s2_flight == '0);

  always_comb begin
    d2 = '0;
    d2.write = 1'b1;
    d2.visit = s2_op.kind == TMR_OP_VISIT;
    d2.sid = s2_op.sid;
    d2.now = s2_op.now;
    d2.st = s2_cur;
    d2.rto_backoff = s2_rto_backoff;
    d2.persist_backoff = s2_persist_backoff;
    d2.persist_start = s2_persist_start;
    d2.tmr_req.sid = s2_op.sid;
    d2.tmr_req.kind = TMR_ACK_NOW;
    d2.tmr_req.reason = HB_HOST;
    d2.rtx_req.sid = s2_op.sid;
    d2.rtx_req.seq = s2_cur.snd_una;
    d2.rtx_req.kind = RTX_FAST;
    cc_action = CC_NONE;

    unique case (s2_op.kind)
      TMR_OP_INSTALL: begin
      end

      TMR_OP_DDR_ERR: begin
        if (!s2_cur.active) begin
          d2.write = 1'b0;
        end else begin
          d2.st.active = 1'b0;
          d2.tmr_push = 1'b1;
          d2.tmr_req.kind = TMR_HANDBACK;
          d2.tmr_req.reason = HB_DDR_ERROR;
        end
      end

      TMR_OP_ACK: begin
        if (!s2_cur.active) begin
          d2.write = 1'b0;
        end else if (s2_op.ack.rst) begin
          d2.st.active = 1'b0;
          d2.tmr_push = 1'b1;
          d2.tmr_req.kind = TMR_HANDBACK;
          d2.tmr_req.reason = HB_RST;
        end else begin
          // Restart keepalive on anything received
          d2.ka_now = 1'b1;
          d2.st.ka_probes = '0;

          d2.st.short_wnd = s2_short_wnd;

          if (new_data) begin
            d2.st.snd_una = s2_op.ack.snd_una;
            d2.st.dup_count = '0;
            d2.st.backoff = '0;
            d2.rto_reset = 1'b1;
            d2.rtx_arm = s2_all_acked ? ARM_STOP : ARM_START;

            // Take an RTT sample when the timed segment is covered
            if (s2_cur.timed_valid && s2_past_timed) begin
              d2.rtt_take = 1'b1;
              d2.st.timed_valid = 1'b0;
            end

            if (s2_cur.in_recovery && s2_past_recover) begin
              cc_action = CC_FULL;
              d2.st.in_recovery = 1'b0;
            end else if (s2_cur.in_recovery) begin
              // Partial acknowledgment resends the next segment
              cc_action = CC_PARTIAL;
              d2.rtx_push = 1'b1;
              d2.rtx_req.seq = s2_op.ack.snd_una;
              d2.st.timed_valid = 1'b0;
            end else begin
              cc_action = s2_cwnd_lt_ssthresh ? CC_SLOW_START : CC_AVOID;
              // Go back N after a timeout: resend the next segment below the recovery point
              if (s2_cur.rto_recovery && s2_past_recover) begin
                d2.st.rto_recovery = 1'b0;
              end else if (s2_cur.rto_recovery) begin
                d2.rtx_push = 1'b1;
                d2.rtx_req.seq = s2_op.ack.snd_una;
                d2.rtx_req.kind = RTX_RTO;
                d2.st.timed_valid = 1'b0;
              end
            end
          end else if (s2_op.ack.dups != '0 && !s2_cur.rto_recovery) begin
            if (s2_cur.in_recovery) begin
              cc_action = CC_INFLATE;
            end else if (s2_cur.dup_count < DupCountW'(DupThresh) && s2_dup_sum >= 4'(DupThresh)) begin
              // Third duplicate: fast retransmit and enter recovery
              cc_action = CC_FAST_RTX;
              d2.st.dup_count = DupCountW'(DupThresh);
              d2.st.in_recovery = 1'b1;
              d2.st.recover = s2_cur.snd_nxt;
              d2.st.timed_valid = 1'b0;
              d2.rtx_push = 1'b1;
            end else begin
              d2.st.dup_count = DupCountW'(s2_dup_sum);
            end
          end

          // Persist stops while anything is in flight, and a window of a
          // whole segment ends it. A visit starts it.
          if (!s2_short_wnd) begin
            d2.persist_arm = ARM_RESET;
          end else if (!idle_after) begin
            d2.persist_arm = ARM_STOP;
          end

          // Acknowledge every second in-order segment at once. Merged
          // segments are answered by one ACK, and an odd one left over
          // starts the delayed-ACK timer.
          if (s2_op.ack.in_order != '0) begin
            d2.st.delack_count = s2_cur.delack_count ^ s2_op.ack.in_order[0];
            d2.delack_arm = d2.st.delack_count ? ARM_START : ARM_STOP;
            if (s2_cur.delack_count || s2_op.ack.in_order > FactCountW'(1)) begin
              d2.tmr_push = 1'b1;
              d2.tmr_req.kind = TMR_ACK_NOW;
            end
          end

          // A FIN drains the started message, so every timer keeps running. Its
          // request takes the queue slot, and a due ACK waits for the delayed-ACK timer.
          if (s2_op.ack.fin && !s2_cur.closing) begin
            d2.st.closing = 1'b1;
            d2.tmr_push = 1'b1;
            d2.tmr_req.kind = TMR_HANDBACK;
            d2.tmr_req.reason = HB_FIN;
            if (s2_op.ack.in_order != '0) begin
              d2.delack_arm = ARM_START;
            end
          end
        end
      end

      TMR_OP_COMMIT: begin
        if (!s2_cur.active) begin
          d2.write = 1'b0;
        end else begin
          // Every session segment carries the acknowledgment
          d2.st.snd_nxt = s2_op.commit.snd_nxt;
          d2.st.delack_count = 1'b0;
          d2.delack_arm = ARM_STOP;

          if (s2_op.commit.data && !s2_cur.timed_valid) begin
            d2.st.timed_valid = 1'b1;
            d2.st.timed_end   = s2_op.commit.snd_nxt;
            d2.st.timed_start = s2_op.now;
          end
          if ((s2_op.commit.data || s2_op.commit.resend) && !s2_cur.rtx_armed) begin
            d2.rtx_arm = ARM_START;
          end
          // A data segment after an expiry is a persist piece and keeps the
          // interval; any other data segment fitted the window
          if (s2_op.commit.data) begin
            d2.persist_arm = s2_cur.persist_fired ? ARM_STOP : ARM_RESET;
            d2.st.persist_fired = 1'b0;
          end
        end
      end

      default: begin
        if (!s2_cur.active) begin
          d2.write = 1'b0;
        end else if (rto_due && s2_retries_out) begin
          d2.st.active = 1'b0;
          d2.tmr_push = 1'b1;
          d2.tmr_req.kind = TMR_HANDBACK;
          d2.tmr_req.reason = HB_RETRIES;
        end else if (ka_due && s2_probes_out) begin
          d2.st.active = 1'b0;
          d2.tmr_push = 1'b1;
          d2.tmr_req.kind = TMR_HANDBACK;
          d2.tmr_req.reason = HB_KEEPALIVE;
        end else begin
          // Retransmission timeout
          if (rto_due) begin
            cc_action = CC_TIMEOUT;
            d2.st.backoff = (s2_cur.backoff == '1) ? s2_cur.backoff : s2_cur.backoff + 1'b1;
            d2.st.in_recovery = 1'b0;
            d2.st.rto_recovery = 1'b1;
            d2.st.recover = s2_cur.snd_nxt;
            d2.st.dup_count = '0;
            d2.st.timed_valid = 1'b0;
            d2.rtx_arm = ARM_BACKOFF;
            d2.rtx_push = 1'b1;
            d2.rtx_req.kind = RTX_RTO;
          end

          // One control segment per visit; the rest wait for the next tick
          if (ka_due) begin
            d2.st.ka_probes = s2_cur.ka_probes + 1'b1;
            d2.ka_now = 1'b1;
            d2.tmr_push = 1'b1;
            d2.tmr_req.kind = TMR_KEEPALIVE;
          end else if (s2_cur.persist_armed && s2_persist_due) begin
            d2.persist_arm = ARM_BACKOFF;
            d2.st.persist_fired = 1'b1;
            d2.tmr_push = 1'b1;
            d2.tmr_req.kind = TMR_PERSIST;
          end else if (s2_cur.delack_armed && s2_delack_due) begin
            d2.st.delack_count = 1'b0;
            d2.delack_arm = ARM_STOP;
            d2.tmr_push = 1'b1;
            d2.tmr_req.kind = TMR_ACK_NOW;
          end

          // Persist runs while the next segment is held back by a window
          // under one segment and nothing is in flight
          if (!s2_cur.persist_armed && s2_hold && s2_cur.short_wnd && s2_flight == '0) begin
            d2.persist_arm = ARM_START;
            d2.st.persist_fired = 1'b0;
          end

          // Hold an idle session's keepalive age inside the serial horizon
          if (!ka_due && s2_ka_age > MaxAge) begin
            d2.ka_now  = 1'b0;
            d2.ka_aged = 1'b1;
          end
        end
      end
    endcase

    d2.cc_take = cc_action != CC_NONE;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 6: congestion window and RTT arithmetic
  // ---------------------------------------------------------------------------

  logic [31:0] cc_cwnd;
  logic [31:0] cc_ssthresh;
  logic [31:0] cc_bytes_acked;
  logic cc_changed;
  logic [SrttW-1:0] rtt_srtt8;
  logic [RttvarW-1:0] rtt_rttvar4;
  logic [31:0] rtt_rto;

  mz_tmr_cc u_cc (
      .clk(clk),
      .action(cc_action),
      .cwnd(s2_cur.cwnd),
      .ssthresh(s2_cur.ssthresh),
      .bytes_acked(s2_cur.bytes_acked),
      .acked(s2_acked),
      .flight(s2_flight),
      .mss(s2_cur.mss),
      .step(s2_step),
      .floor(s2_cur.floor),
      .cwnd_out(cc_cwnd),
      .ssthresh_out(cc_ssthresh),
      .bytes_acked_out(cc_bytes_acked),
      .changed(cc_changed)
  );

  mz_tmr_rtt u_rtt (
      .clk(clk),
      .first(!s2_cur.rtt_seen),
      .sample(s2_sample),
      .srtt8(s2_cur.srtt8),
      .rttvar4(s2_cur.rttvar4),
      .rto_min(set.rto_min),
      .rto_max(set.rto_max),
      .srtt8_out(rtt_srtt8),
      .rttvar4_out(rtt_rttvar4),
      .rto_out(rtt_rto)
  );

  logic   c3_valid;
  logic   c4_valid;
  logic   c5_valid;
  logic   c6_valid;
  carry_t c3;
  carry_t c4;
  carry_t c5;
  carry_t c6;
  carry_t c7_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      c3_valid <= 1'b0;
      c4_valid <= 1'b0;
      c5_valid <= 1'b0;
      c6_valid <= 1'b0;
    end else begin
      c3_valid <= s2_valid;
      c4_valid <= c3_valid;
      c5_valid <= c4_valid;
      c6_valid <= c5_valid;
    end
  end

  // Set the keepalive start a stage after the decision, which only flags it,
  // because the decision settles late and the start is a whole word
  carry_t c4_next;

  always_comb begin
    c4_next = c3;
    if (c3.ka_now) begin
      c4_next.st.ka_start = c3.now;
    end else if (c3.ka_aged) begin
      c4_next.st.ka_start = c3.now - MaxAge;
    end
  end

  always_ff @(posedge clk) begin
    c3 <= d2;
    c4 <= c4_next;
    c5 <= c4;
    c6 <= c5;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: new timeout and the interval of each timer
  // ---------------------------------------------------------------------------

  logic [31:0] rto_next;
  logic [31:0] rto_armed;

  assign rto_next = c6.rtt_take ? rtt_rto : c6.st.rto;
  assign rto_armed = c6.rto_reset ? rto_next :
      (c6.rtx_arm == ARM_BACKOFF) ? c6.rto_backoff : c6.st.rto_cur;

  // The deadline sums wait for stage 7, so the timeout pick and the sums take
  // one stage each
  always_comb begin
    c7_next = c6;

    // Take the window results when they leave the last arithmetic stage
    if (c6.cc_take) begin
      c7_next.st.cwnd = cc_cwnd;
      c7_next.st.ssthresh = cc_ssthresh;
      c7_next.st.bytes_acked = cc_bytes_acked;
      c7_next.cwnd_changed = cc_changed;
    end

    if (c6.rtt_take) begin
      c7_next.st.rtt_seen = 1'b1;
      c7_next.st.srtt8 = rtt_srtt8;
      c7_next.st.rttvar4 = rtt_rttvar4;
      c7_next.st.rto = rtt_rto;
    end
    c7_next.st.rto_cur = rto_armed;

    unique case (c6.rtx_arm)
      ARM_STOP: c7_next.st.rtx_armed = 1'b0;
      ARM_START, ARM_BACKOFF: c7_next.st.rtx_armed = 1'b1;
      default: ;
    endcase

    // The interval goes back to PERSIST once a segment fits the window
    unique case (c6.persist_arm)
      ARM_STOP: c7_next.st.persist_armed = 1'b0;
      ARM_RESET: begin
        c7_next.st.persist_armed = 1'b0;
        c7_next.st.persist_intvl = '0;
      end
      ARM_START: begin
        c7_next.st.persist_armed = 1'b1;
        c7_next.st.persist_intvl = c6.persist_start;
      end
      ARM_BACKOFF: c7_next.st.persist_intvl = c6.persist_backoff;
      default: ;
    endcase

    unique case (c6.delack_arm)
      ARM_STOP:  c7_next.st.delack_armed = 1'b0;
      ARM_START: c7_next.st.delack_armed = 1'b1;
      default:   ;
    endcase
  end

  logic   c7_valid;
  carry_t c7;

  always_ff @(posedge clk) begin
    if (rst) begin
      c7_valid <= 1'b0;
    end else begin
      c7_valid <= c6_valid;
    end
  end

  always_ff @(posedge clk) begin
    c7 <= c7_next;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: deadlines
  // ---------------------------------------------------------------------------

  tmr_time_t rtx_deadline;
  tmr_time_t persist_deadline;
  tmr_time_t delack_deadline;
  carry_t c8_next;

  mz_tmr_add #(
      .Width(TickW)
  ) u_rtx_deadline (
      .a(c7.now),
      .b(c7.st.rto_cur),
      .carry_in(1'b0),
      .sum(rtx_deadline)
  );

  mz_tmr_add #(
      .Width(TickW)
  ) u_persist_deadline (
      .a(c7.now),
      .b(c7.st.persist_intvl),
      .carry_in(1'b0),
      .sum(persist_deadline)
  );

  mz_tmr_add #(
      .Width(TickW)
  ) u_delack_deadline (
      .a(c7.now),
      .b(tmr_time_t'(set.delack)),
      .carry_in(1'b0),
      .sum(delack_deadline)
  );

  always_comb begin
    c8_next = c7;
    if (c7.rtx_arm == ARM_START || c7.rtx_arm == ARM_BACKOFF) begin
      c8_next.st.rtx_deadline = rtx_deadline;
    end
    if (c7.persist_arm == ARM_START || c7.persist_arm == ARM_BACKOFF) begin
      c8_next.st.persist_deadline = persist_deadline;
    end
    if (c7.delack_arm == ARM_START) begin
      c8_next.st.delack_deadline = delack_deadline;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      c8_valid <= 1'b0;
    end else begin
      c8_valid <= c7_valid;
    end
  end

  always_ff @(posedge clk) begin
    c8 <= c8_next;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: write back and queue requests
  // ---------------------------------------------------------------------------

  logic cancel;

  // A visit that finds a request queue full does nothing and is retried on
  // the next tick
  assign cancel = c8.visit && ((c8.tmr_push && tmr_full) || (c8.rtx_push && rtx_full));
  assign pipe_we = c8_valid && c8.write && !cancel;
  assign tmr_push = pipe_we && c8.tmr_push;
  assign tmr_push_data = c8.tmr_req;
  assign rtx_push = pipe_we && c8.rtx_push;
  assign rtx_push_data = c8.rtx_req;

  always_ff @(posedge clk) begin
    if (rst) begin
      cwnd_valid <= 1'b0;
    end else begin
      cwnd_valid <= pipe_we && c8.cwnd_changed;
    end
  end

  always_ff @(posedge clk) begin
    cwnd_sid <= c8.sid;
    cwnd <= c8.st.cwnd;
  end
endmodule
