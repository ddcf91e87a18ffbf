// Issued and committed numbers, frames in flight

module mz_sess_commit
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic inst_valid,
    input sid_t inst_sid,
    input logic [CmdMaxWords-1:0][AxiDataW-1:0] inst_words,

    // New frame from the builder
    input logic alloc_valid,
    input job_t alloc_job,
    input logic alloc_checked,
    output logic alloc_ok,
    output flight_idx_t alloc_idx,
    input logic [$clog2(FlightDepth+1)-1:0] report_free,
    input logic [$clog2(FlightDepth+1)-1:0] fdone_free,

    // Checks of a speculative fire
    input logic chk_valid,
    input flight_idx_t chk_idx,
    input logic chk_ok,
    input logic chk_ok_alt,
    input refuse_reason_e chk_reason,
    input refuse_reason_e chk_reason_alt,

    mz_frame_done_if.dst frame_done,
    input logic [CfgSessions-1:0] stopped,
    // Sessions whose message's last segment has not ended, and free descriptors
    input logic [CfgSessions-1:0] msg_held,
    input logic [CfgSessions-1:0] desc_avail,
    input logic [CfgSessions-1:0] desc_after_one,
    input logic [CfgSessions-1:0] desc_after_two,

    // Verdict for the frame builder
    output logic go_valid,
    output job_id_t go_id,
    output logic go_ok,
    output refuse_reason_e go_reason,

    output seq_t iss_nxt[CfgSessions],
    // Carry into the high half of iss_nxt still to be added, +1 (01) or -1 (11)
    output logic [1:0] nxt_carry[CfgSessions],
    output logic [15:0] iss_ip_id[CfgSessions],
    output rec_t iss_rec[CfgSessions],
    output ctr_ahead_t iss_ahead[CfgSessions],
    output seq_t com_nxt[CfgSessions],
    output rec_t com_rec[CfgSessions],
    output logic [1:0] undecided[CfgSessions],
    output logic [1:0] fires_ahead[CfgSessions],
    // Sessions with a descriptor free once the frames in flight that can no longer
    // abort have pushed theirs
    output logic [CfgSessions-1:0] held_desc,
    output logic [CfgSessions-1:0] lead_valid,
    output flight_idx_t lead_idx[CfgSessions],
    output logic [CfgSessions-1:0] flight_busy,
    // Sessions whose issued numbers and views above lag this cycle
    output logic [CfgSessions-1:0] pend,
    output flight_t flight[FlightDepth],
    // Committed bytes of the message of each session's last ended host segment,
    // and whether a host segment of the session was dropped since its install
    output logic [15:0] msg_com[CfgSessions],
    output logic [CfgSessions-1:0] cut_seen,
    output logic [CfgSessions-1:0] cut_new,
    output logic res_valid,
    output flight_idx_t res_idx,
    output logic res_abort,
    // Counters a committed fire hands to the template unit in this cycle
    output logic ctr_commit_valid,
    output sid_t ctr_commit_sid,
    output ctr_mask_t ctr_commit_mask,

    // Frame results
    output logic report_push,
    output report_t report,
    output logic fdone_push,
    output done_t fdone,
    mz_ctr_if.src ctr,
    mz_txcommit_if.src txcommit,
    output logic host_seg_committed,
    output logic resend_committed
);
  localparam int unsigned CountW = $clog2(FlightDepth + 1);

  logic [FlightDepth-1:0] used;
  logic [CountW-1:0] used_count;
  logic free_any;
  flight_idx_t free_pick;

  logic verdict_any;
  flight_idx_t verdict_pick;
  logic [FlightDepth-1:0] desc_now;
  logic [FlightDepth-1:0] desc_sure;
  logic desc_fail;
  logic tail_more;
  logic tail_q;
  sid_t tail_q_sid;

  flight_t done_entry;
  flight_idx_t done_idx;
  logic done_commit;
  logic done_data;
  seq_t done_end;
  rec_t done_rec;

  flight_t aborted;
  flight_t new_entry;
  logic drop_back;
  logic back_any;
  sid_t back_sid;
  logic [15:0] back_pay_len;
  logic back_takes_ip_id;
  logic back_takes_rec;
  ctr_mask_t back_ctr_mask;

  logic [CfgSessions-1:0] touched;
  logic [CfgSessions-1:0] busy_q;
  logic [CfgSessions-1:0] busy_now;
  logic [1:0] undecided_now[CfgSessions];
  logic [1:0] fires_now[CfgSessions];
  logic [1:0] owed_now[CfgSessions];
  logic [1:0] push_owed[CfgSessions];
  logic [CfgSessions-1:0] lead_now;
  flight_idx_t lead_idx_now[CfgSessions];
  logic [1:0] settled[FlightDepth];

  // Changes to the issued numbers, applied one cycle after their event, with the
  // sessions they name decoded
  logic [CfgSessions-1:0] take_hit;
  logic [CfgSessions-1:0] back_hit;
  logic [CfgSessions-1:0] hand_hit;
  logic [15:0] take_len;
  logic [15:0] back_len;
  logic take_ip_id;
  logic take_rec;
  ctr_mask_t take_ctr;
  logic back_ip_id;
  logic back_rec;
  ctr_mask_t back_ctr;
  ctr_mask_t hand_ctr;
  logic [15:0] alloc_len;
  logic [15:0] abort_len;

  cmd_install_w2_t w2;
  cmd_install_w3_t w3;
  cmd_install_w7_t w7;

  assign w2 = cmd_install_w2_t'(inst_words[2]);
  assign w3 = cmd_install_w3_t'(inst_words[3]);
  assign w7 = cmd_install_w7_t'(inst_words[7]);

  // Free entry and room for what the frame will report
  always_comb begin
    free_any  = 1'b0;
    free_pick = '0;
    for (int i = FlightDepth - 1; i >= 0; i--) begin
      if (!used[i]) begin
        free_any  = 1'b1;
        free_pick = flight_idx_t'(i);
      end
    end
  end

  // Count the entries in use as they are taken and freed, so that the room check
  // starts from a register
  always_ff @(posedge clk) begin
    if (rst) begin
      used_count <= '0;
    end else begin
      used_count <= used_count + CountW'(alloc_valid) - CountW'(frame_done.valid && used[done_idx]);
    end
  end

  assign alloc_idx = free_pick;
  assign alloc_ok  = free_any && (report_free > used_count) && (fdone_free > used_count);

  // Per-session view of the frames in flight, registered
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      undecided_now[s] = '0;
      fires_now[s] = '0;
      owed_now[s] = '0;
      lead_now[s] = 1'b0;
      lead_idx_now[s] = '0;
      busy_now[s] = 1'b0;
      for (int i = 0; i < FlightDepth; i++) begin
        if (used[i] && flight[i].sid == sid_t'(s) && flight[i].kind != JOB_RAW) begin
          busy_now[s] = 1'b1;
          if (flight[i].kind == JOB_FIRE) begin
            fires_now[s] = fires_now[s] + 1'b1;
          end
          if ((flight[i].kind == JOB_HOST_SEG || (flight[i].kind == JOB_FIRE &&
                                                  !flight[i].undecided)) && owed_now[s] != 2'd3) begin
            owed_now[s] = owed_now[s] + 1'b1;
          end
          if (flight[i].undecided) begin
            undecided_now[s] = undecided_now[s] + 1'b1;
            lead_now[s] = 1'b1;
            lead_idx_now[s] = flight_idx_t'(i);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    undecided <= undecided_now;
    fires_ahead <= fires_now;
    push_owed <= owed_now;
    lead_valid <= lead_now;
    lead_idx <= lead_idx_now;
  end

  // Register, for the fires held behind a message, whether a descriptor is free once
  // the frames ahead that owe a push have committed. The count and the descriptor bits
  // are one cycle apart in the same way, so a frame that ends is counted exactly once.
  always_ff @(posedge clk) begin
    if (rst) begin
      held_desc <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        case (push_owed[s])
          2'd0: held_desc[s] <= desc_avail[s];
          2'd1: held_desc[s] <= desc_after_one[s];
          2'd2: held_desc[s] <= desc_after_two[s];
          default: held_desc[s] <= 1'b0;
        endcase
      end
    end
  end

  // Sessions touched by a frame event in this cycle
  always_comb begin
    touched = '0;
    if (alloc_valid && alloc_job.kind != JOB_RAW) begin
      touched[alloc_job.sid] = 1'b1;
    end
    if (res_valid) begin
      touched[aborted.sid] = 1'b1;
    end
    if (frame_done.valid && used[done_idx]) begin
      touched[done_entry.sid] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pend   <= '0;
      busy_q <= '0;
    end else begin
      pend   <= touched;
      busy_q <= busy_now;
    end
  end

  assign flight_busy = busy_q | pend;

  // Resolution of an open fire: its end, or its checksum beat
  assign done_idx = flight_idx_t'(frame_done.id);
  assign done_entry = flight[done_idx];
  always_comb begin
    res_valid = 1'b0;
    res_idx   = done_idx;
    res_abort = 1'b0;
    if (frame_done.valid && used[done_idx]) begin
      res_valid = done_entry.undecided;
      res_abort = !frame_done.committed;
    end else if (frame_done.pass_valid && used[flight_idx_t'(frame_done.pass_id)] &&
                 flight[flight_idx_t'(frame_done.pass_id)].undecided &&
                 flight[flight_idx_t'(frame_done.pass_id)].kind == JOB_FIRE) begin
      res_valid = 1'b1;
      res_idx   = flight_idx_t'(frame_done.pass_id);
    end
  end
  assign aborted = flight[res_idx];

  // A frame that the builder dropped before its start gives back what it took
  // from the issued numbers, like an aborted fire
  assign drop_back = frame_done.valid && used[done_idx] && !frame_done.committed &&
      !done_entry.undecided && done_entry.kind != JOB_RAW;
  assign back_any = (res_valid && res_abort) || drop_back;
  assign back_sid = drop_back ? done_entry.sid : aborted.sid;
  assign back_takes_ip_id = drop_back ? done_entry.takes_ip_id : aborted.takes_ip_id;
  assign back_takes_rec = drop_back ? done_entry.takes_rec : aborted.takes_rec;
  assign back_ctr_mask = drop_back ? done_entry.ctr_mask : aborted.ctr_mask;
  assign back_pay_len = drop_back ? ((done_entry.kind == JOB_HOST_SEG) ? done_entry.pay_len : '0) :
      ((aborted.kind == JOB_FIRE) ? aborted.pay_len : '0);

  // Find another last segment of the ending frame's session still in flight, which a
  // one-segment message issued behind the ending one leaves
  always_comb begin
    tail_more = 1'b0;
    for (int i = 0; i < FlightDepth; i++) begin
      if (used[i] && flight_idx_t'(i) != done_idx && flight[i].kind == JOB_HOST_SEG &&
          flight[i].msg_last && flight[i].sid == done_entry.sid) begin
        tail_more = 1'b1;
      end
    end
  end

  // Register the end of a session's last message segment in flight. The descriptor of a
  // committed one reaches desc_avail two cycles after its end, the cycle in which the
  // fires built behind it may take their verdicts.
  always_ff @(posedge clk) begin
    if (rst) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= frame_done.valid && used[done_idx] && done_entry.kind == JOB_HOST_SEG &&
          done_entry.msg_last && !tail_more;
    end
    tail_q_sid <= done_entry.sid;
  end

  // A waiting spec = none fire passes DESC without the end of the segment ahead once a
  // descriptor is sure for it, or once its session has stopped, where the frame builder
  // drops it for the stop
  always_comb begin
    for (int i = 0; i < FlightDepth; i++) begin
      desc_now[i] = desc_avail[flight[i].sid];
      desc_sure[i] = flight[i].spec == SPEC_NONE && settled[i] == 2'd2 &&
          (held_desc[flight[i].sid] || stopped[flight[i].sid]);
    end
  end

  // Next verdict that can be given
  always_comb begin
    verdict_any  = 1'b0;
    verdict_pick = '0;
    for (int i = FlightDepth - 1; i >= 0; i--) begin
      if (used[i] && flight[i].verdict_due && flight[i].checked && !flight[i].has_lead &&
          (!flight[i].desc_late || desc_sure[i])) begin
        verdict_any  = 1'b1;
        verdict_pick = flight_idx_t'(i);
      end
    end
  end

  // Entry of a new frame
  always_comb begin
    new_entry = '0;
    new_entry.kind = alloc_job.kind;
    new_entry.sid = alloc_job.sid;
    new_entry.trg = alloc_job.trg;
    new_entry.tmpl = alloc_job.tmpl;
    new_entry.spec = alloc_job.spec;
    new_entry.undecided = (alloc_job.kind == JOB_FIRE) || (alloc_job.kind == JOB_RESEND);
    new_entry.verdict_due = !alloc_checked;
    new_entry.checked = alloc_checked;
    new_entry.ok = 1'b1;
    new_entry.ok_alt = 1'b1;
    new_entry.has_lead = alloc_job.has_lead;
    new_entry.lead = alloc_job.lead;
    new_entry.seq = alloc_job.seq;
    new_entry.alt_seq = alloc_job.alt_seq;
    new_entry.pay_len = alloc_job.pay_len;
    new_entry.ip_id = alloc_job.ip_id;
    new_entry.alt_ip_id = alloc_job.alt_ip_id;
    new_entry.rec_seq = alloc_job.rec_seq;
    new_entry.alt_rec_seq = alloc_job.alt_rec_seq;
    new_entry.ctr_mask = (alloc_job.kind == JOB_FIRE) ? alloc_job.ctr_mask : '0;
    new_entry.takes_rec = alloc_job.takes_rec;
    new_entry.ends_rec = (alloc_job.kind == JOB_FIRE && alloc_job.takes_rec) ||
        (alloc_job.kind == JOB_HOST_SEG && alloc_job.msg_last && alloc_job.hdr.mode != MODE_TCP);
    new_entry.takes_ip_id = alloc_job.takes_ip_id;
    new_entry.msg_start = alloc_job.msg_start;
    new_entry.msg_last = alloc_job.msg_last;
    new_entry.tag = alloc_job.tag;
    new_entry.msg_total = alloc_job.msg_total;
    new_entry.tcp_flags = alloc_job.tcp_flags;
    new_entry.tsval = alloc_job.tsval;
    // A fire built behind a segment that has ended since waits no longer
    new_entry.desc_late = alloc_job.desc_late && msg_held[alloc_job.sid] &&
        !(tail_q && tail_q_sid == alloc_job.sid);
    new_entry.desc_check = alloc_job.desc_late;
    // A waiting spec = none fire passed the rest in stage C and takes a verdict on DESC
    if (alloc_job.desc_wait) begin
      new_entry.verdict_due = 1'b1;
      new_entry.reason = RSN_DESC;
      new_entry.reason_alt = RSN_DESC;
    end
    if (res_valid && res_abort && alloc_job.has_lead && alloc_job.lead == res_idx) begin
      new_entry.has_lead = 1'b0;
      new_entry.alt_used = 1'b1;
    end else if (res_valid && alloc_job.has_lead && alloc_job.lead == res_idx) begin
      new_entry.has_lead = 1'b0;
    end
  end

  // Count the cycles that each entry has been in the table with no open frame ahead,
  // up to 2. held_desc counts the frames in the table two cycles earlier, so it covers
  // every frame ahead of an entry from then on.
  always_ff @(posedge clk) begin
    for (int i = 0; i < FlightDepth; i++) begin
      if (alloc_valid && free_pick == flight_idx_t'(i)) begin
        settled[i] <= '0;
      end else if (flight[i].has_lead) begin
        settled[i] <= '0;
      end else if (settled[i] != 2'd2) begin
        settled[i] <= settled[i] + 1'b1;
      end
    end
  end

  // Flight table
  always_ff @(posedge clk) begin
    if (rst) begin
      used <= '0;
    end else begin
      for (int i = 0; i < FlightDepth; i++) begin
        if (res_valid && used[i] && flight[i].has_lead && flight[i].lead == res_idx) begin
          flight[i].has_lead <= 1'b0;
          flight[i].alt_used <= res_abort;
        end
      end
      if (res_valid && !res_abort) begin
        flight[res_idx].undecided <= 1'b0;
      end
      if (chk_valid) begin
        flight[chk_idx].checked <= 1'b1;
        flight[chk_idx].ok <= chk_ok;
        flight[chk_idx].ok_alt <= chk_ok_alt;
        flight[chk_idx].reason <= chk_reason;
        flight[chk_idx].reason_alt <= chk_reason_alt;
      end
      if (verdict_any) begin
        flight[verdict_pick].verdict_due <= 1'b0;
      end
      // Release on the held bit too, for a fire entered after the end's pulse and
      // before msg_held fell
      for (int i = 0; i < FlightDepth; i++) begin
        if ((tail_q && flight[i].sid == tail_q_sid) || !msg_held[flight[i].sid]) begin
          flight[i].desc_late <= 1'b0;
        end
      end
      // Fail both variants on DESC, which is the reason of a variant that passed the rest
      if (verdict_any && desc_fail) begin
        flight[verdict_pick].ok <= 1'b0;
        flight[verdict_pick].ok_alt <= 1'b0;
      end
      if (frame_done.valid) begin
        used[done_idx] <= 1'b0;
      end
      if (alloc_valid) begin
        used[free_pick]   <= 1'b1;
        flight[free_pick] <= new_entry;
      end
    end
  end

  assign desc_fail = flight[verdict_pick].desc_check && !desc_now[verdict_pick] &&
      !desc_sure[verdict_pick];

  // Verdict pulse
  always_ff @(posedge clk) begin
    if (rst) begin
      go_valid <= 1'b0;
    end else begin
      go_valid <= verdict_any;
    end
    go_id <= job_id_t'(verdict_pick);
    go_ok <= (flight[verdict_pick].alt_used ? flight[verdict_pick].ok_alt :
              flight[verdict_pick].ok) && !desc_fail;
    go_reason <= flight[verdict_pick].alt_used ? flight[verdict_pick].reason_alt :
        flight[verdict_pick].reason;
  end

  // Committed values of the frame that ended
  assign done_commit = frame_done.valid && used[done_idx] && frame_done.committed;
  assign done_data = (done_entry.kind == JOB_FIRE) || (done_entry.kind == JOB_HOST_SEG);
  assign done_end = frame_done.seq + 32'(frame_done.pay_len);
  assign done_rec = done_entry.alt_used ? done_entry.alt_rec_seq : done_entry.rec_seq;

  assign ctr_commit_valid = done_commit && done_entry.kind == JOB_FIRE;
  assign ctr_commit_sid = done_entry.sid;
  assign ctr_commit_mask = done_entry.ctr_mask;

  // Register the changes of this cycle's frame, abort and commit
  assign alloc_len = (alloc_job.kind == JOB_FIRE || alloc_job.kind == JOB_HOST_SEG) ?
      alloc_job.pay_len : '0;
  assign abort_len = back_pay_len;

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (rst) begin
        take_hit[s] <= 1'b0;
        back_hit[s] <= 1'b0;
        hand_hit[s] <= 1'b0;
      end else begin
        take_hit[s] <= alloc_valid && alloc_job.kind != JOB_RAW && alloc_job.sid == sid_t'(s);
        back_hit[s] <= back_any && back_sid == sid_t'(s);
        hand_hit[s] <= done_commit && done_entry.kind == JOB_FIRE && done_entry.sid == sid_t'(s);
      end
    end
    take_len   <= alloc_len;
    back_len   <= abort_len;
    take_ip_id <= alloc_job.takes_ip_id;
    take_rec   <= alloc_job.takes_rec;
    take_ctr   <= (alloc_job.kind == JOB_FIRE) ? alloc_job.ctr_mask : '0;
    back_ip_id <= back_takes_ip_id;
    back_rec   <= back_takes_rec;
    back_ctr   <= back_ctr_mask;
    hand_ctr   <= done_entry.ctr_mask;
  end

  // Add a frame's bytes to the low half and take an aborted frame's bytes back, in
  // carry-save form. The carry or borrow out of the low half reaches the high half a
  // cycle later, because one 32-bit add per session does not fit the clock. The upper
  // ten bits are added for both carries from the lower eight and then selected, because
  // a ripple add over all 18 bits in each of the 64 sessions misses the clock.
  function automatic logic [17:0] move_low(logic [15:0] value, logic [15:0] add, logic [15:0] sub);
    logic [17:0] low_sum;
    logic [17:0] low_carry;
    logic [ 8:0] lower;
    logic [ 9:0] upper_plain;
    logic [ 9:0] upper_carry;
    low_sum = {2'b00, value} ^ {2'b00, add} ^ ~{2'b00, sub};
    low_carry = (({2'b00, value} & {2'b00, add}) | ({2'b00, value} & ~{2'b00, sub}) |
                 ({2'b00, add} & ~{2'b00, sub})) << 1;
    lower = 9'(low_sum[7:0]) + 9'(low_carry[7:0]) + 9'd1;
    upper_plain = low_sum[17:8] + low_carry[17:8];
    upper_carry = low_sum[17:8] + low_carry[17:8] + 10'd1;
    return {lower[8] ? upper_carry : upper_plain, lower[7:0]};
  endfunction

  // Register a commit's record, and step the session's committed record a cycle
  // later, because the 64-bit step after the pick of the flight entry and the fan-out
  // to every session do not fit one cycle. Commits of one session are a frame apart.
  logic [CfgSessions-1:0] rec_hit;
  rec_t rec_done;

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (rst) begin
        rec_hit[s] <= 1'b0;
      end else begin
        rec_hit[s] <= done_commit && done_data && done_entry.ends_rec &&
            done_entry.sid == sid_t'(s);
      end
    end
    rec_done <= done_rec;
  end

  // Apply them to every session they name
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      logic take;
      logic back;
      logic hand;
      logic rec_up;
      logic rec_down;
      logic id_up;
      logic id_down;
      take = take_hit[s];
      back = back_hit[s];
      hand = hand_hit[s];
      rec_up = take && take_rec && !(back && back_rec);
      rec_down = back && back_rec && !(take && take_rec);
      id_up = take && take_ip_id && !(back && back_ip_id);
      id_down = back && back_ip_id && !(take && take_ip_id);
      if (inst_valid && inst_sid == sid_t'(s)) begin
        iss_nxt[s]   <= w2.snd_nxt;
        nxt_carry[s] <= 2'b00;
        com_nxt[s]   <= w2.snd_nxt;
        iss_ip_id[s] <= w7.ip_id;
        iss_rec[s]   <= w3.rec_seq;
        com_rec[s]   <= w3.rec_seq;
        iss_ahead[s] <= '0;
      end else begin
        if (take || back) begin
          logic [17:0] low;
          low = move_low(iss_nxt[s][15:0], take ? take_len : '0, back ? back_len : '0);
          iss_nxt[s][15:0] <= low[15:0];
          nxt_carry[s] <= low[17:16];
        end else begin
          nxt_carry[s] <= 2'b00;
        end
        case (nxt_carry[s])
          2'b01:   iss_nxt[s][31:16] <= iss_nxt[s][31:16] + 1'b1;
          2'b11:   iss_nxt[s][31:16] <= iss_nxt[s][31:16] - 1'b1;
          default: ;
        endcase
        if (id_up) begin
          iss_ip_id[s] <= iss_ip_id[s] + 1'b1;
        end else if (id_down) begin
          iss_ip_id[s] <= iss_ip_id[s] - 1'b1;
        end
        if (rec_up || rec_down) begin
          iss_rec[s] <= step_rec(iss_rec[s], rec_down);
        end
        if (take || back || hand) begin
          for (int c = 0; c < AppCtrs; c++) begin
            iss_ahead[s][c] <= iss_ahead[s][c] + 2'(take && take_ctr[c]) -
                2'(back && back_ctr[c]) - 2'(hand && hand_ctr[c]);
          end
        end
        if (done_commit && done_data && done_entry.sid == sid_t'(s)) begin
          com_nxt[s] <= done_end;
        end
        if (rec_hit[s]) begin
          com_rec[s] <= rec_done + 1'b1;
        end
      end
    end
  end

  // Follow the committed bytes of each session's message in frame order. From
  // the first dropped segment on, the count keeps the bytes of the message that
  // was cut, and cut_new marks that a later message lost its start too.
  logic seg_end;
  logic [CfgSessions-1:0] seg_hot;
  sid_t seg_sid;
  logic seg_start;
  logic seg_committed;
  logic [15:0] seg_len;
  logic [15:0] seg_base;
  logic [15:0] seg_held;
  logic [15:0] seg_next;
  logic [15:0] msg_now;

  assign seg_end = frame_done.valid && used[done_idx] && done_entry.kind == JOB_HOST_SEG;

  always_ff @(posedge clk) begin
    if (rst) begin
      cut_seen <= '0;
      cut_new  <= '0;
    end else begin
      if (seg_end && !frame_done.committed) begin
        cut_seen[done_entry.sid] <= 1'b1;
        if (cut_seen[done_entry.sid] && done_entry.msg_start) begin
          cut_new[done_entry.sid] <= 1'b1;
        end
      end
      if (inst_valid) begin
        cut_seen[inst_sid] <= 1'b0;
        cut_new[inst_sid]  <= 1'b0;
      end
    end
  end

  // Register the segment end with its session decoded and the count it starts from,
  // and add its bytes a cycle later. The count is taken with the bytes of an end in
  // the cycle before, so that ends in back-to-back cycles chain.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (rst) begin
        seg_hot[s] <= 1'b0;
      end else begin
        seg_hot[s] <= seg_end && done_entry.sid == sid_t'(s) && !cut_seen[s] &&
            !(inst_valid && inst_sid == sid_t'(s));
      end
    end
    seg_sid <= done_entry.sid;
    seg_start <= done_entry.msg_start;
    seg_committed <= frame_done.committed;
    seg_len <= frame_done.pay_len;
    seg_held <= msg_now;
  end

  assign seg_base = seg_start ? '0 : seg_held;
  assign seg_next = seg_committed ? seg_base + seg_len : seg_base;

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (inst_valid && inst_sid == sid_t'(s)) begin
        msg_com[s] <= '0;
      end else if (seg_hot[s]) begin
        msg_com[s] <= seg_next;
      end
    end
  end

  // A dropped segment can end in the cycle after a sent one of its session, while
  // the bytes of that one are still being added
  assign msg_now = (seg_hot != '0 && seg_sid == done_entry.sid) ? seg_next :
      msg_com[done_entry.sid];

  // Report fires, complete sends, broadcast commits
  always_ff @(posedge clk) begin
    if (rst) begin
      report_push <= 1'b0;
      fdone_push <= 1'b0;
      ctr.valid <= 1'b0;
      txcommit.valid <= 1'b0;
      host_seg_committed <= 1'b0;
      resend_committed <= 1'b0;
    end else begin
      report_push <= frame_done.valid && used[done_idx] && done_entry.kind == JOB_FIRE;
      fdone_push <= frame_done.valid && used[done_idx] &&
          (done_entry.kind == JOB_RAW || (done_entry.kind == JOB_HOST_SEG && done_entry.msg_last));
      ctr.valid <= done_commit && done_entry.kind == JOB_FIRE && done_entry.ctr_mask != '0;
      txcommit.valid <= done_commit && done_entry.kind != JOB_RAW;
      host_seg_committed <= done_commit && done_entry.kind == JOB_HOST_SEG;
      resend_committed <= done_commit && done_entry.kind == JOB_RESEND;
    end
    report.fired <= frame_done.committed;
    report.refusal.trg <= done_entry.trg;
    report.refusal.tmpl <= done_entry.tmpl;
    report.refusal.sid <= done_entry.sid;
    if (done_entry.checked && !(done_entry.alt_used ? done_entry.ok_alt : done_entry.ok)) begin
      report.refusal.reason <= done_entry.alt_used ? done_entry.reason_alt : done_entry.reason;
    end else if (frame_done.stale) begin
      report.refusal.reason <= RSN_STALE;
    end else if (stopped[done_entry.sid]) begin
      report.refusal.reason <= RSN_SESSION;
    end else begin
      report.refusal.reason <= RSN_KILL;
    end
    report.seq <= frame_done.seq;
    report.rec_seq <= done_entry.takes_rec ? done_rec : '0;
    report.pay_len <= frame_done.pay_len;
    report.time_first_beat <= frame_done.time_first_beat;

    fdone.tag <= done_entry.tag;
    fdone.opcode <= (done_entry.kind == JOB_RAW) ? OP_RAW_SEND : OP_HOST_SEND;
    // The last segment of a cut message completes it with the bytes already sent
    if (done_entry.kind == JOB_RAW) begin
      fdone.status <= ST_OK;
      fdone.detail <= 64'(frame_done.pay_len);
    end else if (frame_done.committed) begin
      fdone.status <= ST_OK;
      fdone.detail <= 64'(done_entry.msg_total);
    end else begin
      fdone.status <= ST_HANDED_BACK;
      fdone.detail <= (done_entry.msg_start || cut_new[done_entry.sid]) ? '0 : 64'(msg_now);
    end

    ctr.sid <= done_entry.sid;
    ctr.inc_mask <= done_entry.ctr_mask;

    txcommit.sid <= done_entry.sid;
    txcommit.kind <= done_entry.kind;
    txcommit.seq <= frame_done.seq;
    txcommit.pay_len <= frame_done.pay_len;
    txcommit.pay_sum <= frame_done.pay_sum;
    txcommit.tcp_flags <= done_entry.tcp_flags;
    txcommit.snd_nxt <= done_data ? done_end : com_nxt[done_entry.sid];
    txcommit.tsval <= done_entry.tsval;
  end
endmodule
