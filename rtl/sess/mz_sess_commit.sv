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

    // Verdict for the frame builder
    output logic go_valid,
    output job_id_t go_id,
    output logic go_ok,
    output refuse_reason_e go_reason,

    output seq_t iss_nxt[CfgSessions],
    output logic [15:0] iss_ip_id[CfgSessions],
    output rec_t iss_rec[CfgSessions],
    output ctr_ahead_t iss_ahead[CfgSessions],
    output seq_t com_nxt[CfgSessions],
    output rec_t com_rec[CfgSessions],
    output logic [1:0] undecided[CfgSessions],
    output logic [1:0] fires_ahead[CfgSessions],
    output logic [CfgSessions-1:0] lead_valid,
    output flight_idx_t lead_idx[CfgSessions],
    output logic [CfgSessions-1:0] flight_busy,
    output flight_t flight[FlightDepth],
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
    output logic host_seg_committed
);
  localparam int unsigned CountW = $clog2(FlightDepth + 1);

  logic [FlightDepth-1:0] used;
  logic [CountW-1:0] used_count;
  logic free_any;
  flight_idx_t free_pick;

  logic verdict_any;
  flight_idx_t verdict_pick;

  flight_t done_entry;
  flight_idx_t done_idx;
  logic done_commit;
  logic done_data;
  seq_t done_end;
  rec_t done_rec;

  flight_t aborted;
  flight_t new_entry;

  cmd_install_w2_t w2;
  cmd_install_w3_t w3;
  cmd_install_w7_t w7;

  assign w2 = cmd_install_w2_t'(inst_words[2]);
  assign w3 = cmd_install_w3_t'(inst_words[3]);
  assign w7 = cmd_install_w7_t'(inst_words[7]);

  // Free entry and room for what the frame will report
  always_comb begin
    free_any   = 1'b0;
    free_pick  = '0;
    used_count = '0;
    for (int i = FlightDepth - 1; i >= 0; i--) begin
      if (!used[i]) begin
        free_any  = 1'b1;
        free_pick = flight_idx_t'(i);
      end
    end
    for (int i = 0; i < FlightDepth; i++) begin
      used_count = used_count + CountW'(used[i]);
    end
  end

  assign alloc_idx = free_pick;
  assign alloc_ok  = free_any && (report_free > used_count) && (fdone_free > used_count);

  // Per-session view of the frames in flight
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      undecided[s] = '0;
      fires_ahead[s] = '0;
      lead_valid[s] = 1'b0;
      lead_idx[s] = '0;
      flight_busy[s] = 1'b0;
      for (int i = 0; i < FlightDepth; i++) begin
        if (used[i] && flight[i].sid == sid_t'(s) && flight[i].kind != JOB_RAW) begin
          flight_busy[s] = 1'b1;
          if (flight[i].kind == JOB_FIRE) begin
            fires_ahead[s] = fires_ahead[s] + 1'b1;
          end
          if (flight[i].undecided) begin
            undecided[s]  = undecided[s] + 1'b1;
            lead_valid[s] = 1'b1;
            lead_idx[s]   = flight_idx_t'(i);
          end
        end
      end
    end
  end

  // Resolution of an open fire: its end, or its checksum beat
  assign done_idx   = flight_idx_t'(frame_done.id);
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

  // Next verdict that can be given
  always_comb begin
    verdict_any  = 1'b0;
    verdict_pick = '0;
    for (int i = FlightDepth - 1; i >= 0; i--) begin
      if (used[i] && flight[i].verdict_due && flight[i].checked && !flight[i].has_lead) begin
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
    new_entry.takes_ip_id = alloc_job.takes_ip_id;
    new_entry.msg_start = alloc_job.msg_start;
    new_entry.msg_last = alloc_job.msg_last;
    new_entry.tag = alloc_job.tag;
    new_entry.msg_total = alloc_job.msg_total;
    new_entry.tcp_flags = alloc_job.tcp_flags;
    new_entry.tsval = alloc_job.tsval;
    if (res_valid && res_abort && alloc_job.has_lead && alloc_job.lead == res_idx) begin
      new_entry.has_lead = 1'b0;
      new_entry.alt_used = 1'b1;
    end else if (res_valid && alloc_job.has_lead && alloc_job.lead == res_idx) begin
      new_entry.has_lead = 1'b0;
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
      if (frame_done.valid) begin
        used[done_idx] <= 1'b0;
      end
      if (alloc_valid) begin
        used[free_pick]   <= 1'b1;
        flight[free_pick] <= new_entry;
      end
    end
  end

  // Verdict pulse
  always_ff @(posedge clk) begin
    if (rst) begin
      go_valid <= 1'b0;
    end else begin
      go_valid <= verdict_any;
    end
    go_id <= job_id_t'(verdict_pick);
    go_ok <= flight[verdict_pick].alt_used ? flight[verdict_pick].ok_alt : flight[verdict_pick].ok;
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

  // Apply this cycle's frame, abort and commit to one session's issued numbers
  task automatic write_numbers(input sid_t sid);
    seq_t nxt;
    logic [15:0] ip_id;
    rec_t rec;
    ctr_ahead_t ahead;
    nxt   = iss_nxt[sid];
    ip_id = iss_ip_id[sid];
    rec   = iss_rec[sid];
    ahead = iss_ahead[sid];

    // Take the numbers of a new frame
    if (alloc_valid && alloc_job.sid == sid && alloc_job.kind != JOB_RAW) begin
      if (alloc_job.kind == JOB_FIRE || alloc_job.kind == JOB_HOST_SEG) begin
        nxt = nxt + 32'(alloc_job.pay_len);
      end
      ip_id = ip_id + 16'(alloc_job.takes_ip_id);
      rec   = rec + rec_t'(alloc_job.takes_rec);
      for (int c = 0; c < AppCtrs; c++) begin
        ahead[c] = ahead[c] + 2'(alloc_job.kind == JOB_FIRE && alloc_job.ctr_mask[c]);
      end
    end

    // Give back the numbers of an aborted frame
    if (res_valid && res_abort && aborted.sid == sid) begin
      if (aborted.kind == JOB_FIRE) begin
        nxt = nxt - 32'(aborted.pay_len);
      end
      ip_id = ip_id - 16'(aborted.takes_ip_id);
      rec   = rec - rec_t'(aborted.takes_rec);
      for (int c = 0; c < AppCtrs; c++) begin
        ahead[c] = ahead[c] - 2'(aborted.ctr_mask[c]);
      end
    end

    // A committed fire hands its counters to the template unit
    if (done_commit && done_entry.sid == sid && done_entry.kind == JOB_FIRE) begin
      for (int c = 0; c < AppCtrs; c++) begin
        ahead[c] = ahead[c] - 2'(done_entry.ctr_mask[c]);
      end
    end

    iss_nxt[sid]   <= nxt;
    iss_ip_id[sid] <= ip_id;
    iss_rec[sid]   <= rec;
    iss_ahead[sid] <= ahead;
  endtask

  // Issued and committed copies
  always_ff @(posedge clk) begin
    if (inst_valid) begin
      iss_nxt[inst_sid]   <= w2.snd_nxt;
      com_nxt[inst_sid]   <= w2.snd_nxt;
      iss_ip_id[inst_sid] <= w7.ip_id;
      iss_rec[inst_sid]   <= w3.rec_seq;
      com_rec[inst_sid]   <= w3.rec_seq;
      iss_ahead[inst_sid] <= '0;
    end else begin
      // Only the sessions named by this cycle's events change, so update those three
      if (alloc_valid && alloc_job.kind != JOB_RAW) begin
        write_numbers(alloc_job.sid);
      end
      if (res_valid && res_abort) begin
        write_numbers(aborted.sid);
      end
      if (done_commit && done_entry.kind == JOB_FIRE) begin
        write_numbers(done_entry.sid);
      end
      if (done_commit && done_data) begin
        com_nxt[done_entry.sid] <= done_end;
        if ((done_entry.kind == JOB_FIRE && done_entry.takes_rec) ||
            (done_entry.kind == JOB_HOST_SEG && done_entry.msg_last && done_entry.takes_rec)) begin
          com_rec[done_entry.sid] <= done_rec + 1'b1;
        end
      end
    end
  end

  // Report fires, complete sends, broadcast commits
  always_ff @(posedge clk) begin
    if (rst) begin
      report_push <= 1'b0;
      fdone_push <= 1'b0;
      ctr.valid <= 1'b0;
      txcommit.valid <= 1'b0;
      host_seg_committed <= 1'b0;
    end else begin
      report_push <= frame_done.valid && used[done_idx] && done_entry.kind == JOB_FIRE;
      fdone_push <= frame_done.valid && used[done_idx] &&
          (done_entry.kind == JOB_RAW || (done_commit && done_entry.kind == JOB_HOST_SEG &&
                                          done_entry.msg_last));
      ctr.valid <= done_commit && done_entry.kind == JOB_FIRE && done_entry.ctr_mask != '0;
      txcommit.valid <= done_commit && done_entry.kind != JOB_RAW;
      host_seg_committed <= done_commit && done_entry.kind == JOB_HOST_SEG;
    end
    report.fired <= frame_done.committed;
    report.refusal.trg <= done_entry.trg;
    report.refusal.tmpl <= done_entry.tmpl;
    report.refusal.sid <= done_entry.sid;
    if (done_entry.checked && !(done_entry.alt_used ? done_entry.ok_alt : done_entry.ok)) begin
      report.refusal.reason <= done_entry.alt_used ? done_entry.reason_alt : done_entry.reason;
    end else begin
      report.refusal.reason <= RSN_KILL;
    end
    report.seq <= frame_done.seq;
    report.rec_seq <= done_entry.takes_rec ? done_rec : '0;
    report.pay_len <= frame_done.pay_len;
    report.time_first_beat <= frame_done.time_first_beat;

    fdone.tag <= done_entry.tag;
    fdone.opcode <= (done_entry.kind == JOB_RAW) ? OP_RAW_SEND : OP_HOST_SEND;
    fdone.status <= ST_OK;
    fdone.detail <= (done_entry.kind == JOB_RAW) ? 64'(frame_done.pay_len) : 64'(done_entry.msg_total);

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
