// Job scheduler and builder

module mz_sess_sched
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    input ptp_t ptp_time,
    input logic [31:0] ts_shift,

    input logic [CfgSessions-1:0] sess_active,
    input logic [CfgSessions-1:0] sess_live,

    // Requests
    input logic fire_valid,
    input job_req_t fire_req,
    output logic fire_take,
    output logic [CfgSessions-1:0] fire_go,
    input logic [CfgSessions-1:0] msg_started,
    mz_resend_if.sched resend,
    input logic ctrl_ack_valid,
    input sid_t ctrl_ack_sid,
    input logic ctrl_dup_valid,
    input sid_t ctrl_dup_sid,
    input logic ctrl_probe_valid,
    input sid_t ctrl_probe_sid,
    input logic host_valid,
    input job_req_t host_req,
    input order_t host_order,
    output logic host_take,
    input logic [15:0] copy_room,
    output logic host_res_valid,
    output logic host_res_ok,
    output logic host_res_window,
    input logic [CfgSessions-1:0] msg_held,
    // Cycles until the port frees if the MAC takes every beat, from the frame builder
    input logic [4:0] port_free_in,
    // Last segment of a message ended on the port
    output logic tail_end_valid,
    output sid_t tail_end_sid,
    input logic raw_valid,
    input job_req_t raw_req,
    input order_t raw_order,
    output logic raw_take,

    // Session table
    output logic hdr_re,
    output sid_t hdr_raddr,
    input sess_hdr_t hdr_rdata,
    input seq_t snd_una[CfgSessions],
    input seq_t rcv_nxt[CfgSessions],
    input logic [31:0] ts_recent[CfgSessions],
    input seq_t wnd_edge[CfgSessions],
    input seq_t cwnd_edge[CfgSessions],
    input seq_t ring_edge[CfgSessions],
    input logic [CfgSessions-1:0] desc_avail,
    input logic [CfgSessions-1:0] held_desc,

    // Issued numbers and frames in flight
    input seq_t iss_nxt[CfgSessions],
    input logic [1:0] nxt_carry[CfgSessions],
    input logic [15:0] iss_ip_id[CfgSessions],
    input rec_t iss_rec[CfgSessions],
    input ctr_ahead_t iss_ahead[CfgSessions],
    input logic [1:0] undecided[CfgSessions],
    input logic [1:0] fires_ahead[CfgSessions],
    input logic [CfgSessions-1:0] lead_valid,
    input flight_idx_t lead_idx[CfgSessions],
    input logic [CfgSessions-1:0] pend,
    input flight_t flight[FlightDepth],
    input logic end_valid,
    input flight_idx_t end_idx,
    input logic res_valid,
    input flight_idx_t res_idx,
    input logic res_abort,
    input logic ctr_commit_valid,
    input sid_t ctr_commit_sid,
    input ctr_mask_t ctr_commit_mask,

    // Allocation of a frame and the verdict of a speculative one
    input logic alloc_ok,
    input flight_idx_t alloc_idx,
    output logic alloc_valid,
    output job_t alloc_job,
    output logic alloc_checked,
    output logic chk_valid,
    output flight_idx_t chk_idx,
    output logic chk_ok,
    output logic chk_ok_alt,
    output refuse_reason_e chk_reason,
    output refuse_reason_e chk_reason_alt,

    // Fires refused before they start
    output logic c_ref_valid,
    output refusal_t c_ref,
    input logic c_ref_ready,
    // Prepare ID that the refused fire took when it was taken
    output logic c_ref_early,
    output logic c_ref_early_pair,
    output prep_id_t c_ref_early_id,

    output logic [CfgSessions-1:0] pipe_busy,
    output logic [CfgSessions-1:0] fire_staged,

    output logic out_valid,
    output job_t out_job,
    output flight_idx_t out_idx,
    input logic out_ready
);
  localparam int unsigned SessIdxW = $clog2(CfgSessions);
  localparam int unsigned GroupSize = (CfgSessions < 8) ? CfgSessions : 8;
  localparam int unsigned Groups = CfgSessions / GroupSize;

  // Pending control segments
  logic [CfgSessions-1:0] ack_pend;
  logic [CfgSessions-1:0] probe_pend;
  logic [CfgSessions-1:0] ctrl_ok;
  logic ack_in_valid;
  sid_t ack_in_sid;
  logic dup_in_valid;
  sid_t dup_in_sid;
  logic probe_in_valid;
  sid_t probe_in_sid;
  logic ctrl_any;
  logic [SessIdxW-1:0] ctrl_pick;

  // Timestamp clock
  logic [31:0] ts_clock;

  // Stages
  logic a_valid;
  job_req_t a_req;
  logic a_fresh;
  logic a_free;
  logic b_ready;

  // Request waiting for stage A
  logic q_valid;
  job_req_t q_req;
  logic [CfgSessions-1:0] q_hot;
  logic q_fire;
  logic q_copy;
  logic [CfgSessions-1:0] q_hazard;
  logic [CfgSessions-1:0] q_fire_hot;
  logic pick_any;
  logic [CfgSessions-1:0] sel_hazard;
  logic [CfgSessions-1:0] sel_fire_hot;

  // Resend offer, registered on entry
  logic rs_valid;
  logic rs_ready;
  sid_t rs_sid;
  seq_t rs_seq;
  logic [15:0] rs_len;
  logic [15:0] rs_sum;
  logic [3:0] rs_slot;

  // Session state of the job in stage A, sampled a cycle before use
  logic b_to_c;
  logic b_to_out;
  logic b_advance;
  job_t b_job;
  check_t b_chk;

  logic [CfgSessions-1:0] a_hot;
  logic a_fire;
  logic [CfgSessions-1:0] a_hazard;
  logic [CfgSessions-1:0] c_hazard;
  logic [CfgSessions-1:0] a_fire_hot;
  logic [CfgSessions-1:0] c_fire_hot;

  logic c_valid;
  logic c_shadow;
  logic [CfgSessions-1:0] c_hot;
  logic c_fire;
  flight_idx_t c_idx;
  check_t c_chk;
  logic c_ok;
  logic c_ok_alt;
  refuse_reason_e c_reason;
  refuse_reason_e c_reason_alt;
  logic c_pass;
  logic c_fail;
  logic c_advance;
  logic c_drop;

  logic sel_fire;
  logic sel_resend;
  logic sel_ctrl;
  logic sel_host;
  logic sel_raw;
  logic issue;
  job_req_t sel_req;
  logic [CfgSessions-1:0] sel_hot;
  logic [CfgSessions-1:0] ctrl_hot;
  logic ctrl_ack;
  logic [CfgSessions-1:0] hazard;
  logic [CfgSessions-1:0] crowded;
  logic [CfgSessions-1:0] live;
  logic [CfgSessions-1:0] fire_ok;
  logic [CfgSessions-1:0] pipe_now;
  logic [CfgSessions-1:0] go_q;
  logic out_free;
  logic out_pop;
  logic spare_valid;
  job_t spare_job;
  flight_idx_t spare_idx;
  logic resend_live;
  logic host_first;
  logic copy_quiet;
  logic a_copy;
  logic c_copy;
  logic out_copy;
  logic spare_copy;
  logic alloc_copy;
  logic host_room;
  logic tail_near;

  logic out_valid_next;
  logic tail_near_q;

  // Let a fire held behind its own message be prepared while the message's last segment
  // is on the wire, once the frame builder has every frame ahead and the port frees in
  // HeldLead cycles, so that its frame starts as the port frees. The test is registered
  // from the next state of the output register and the port count of the cycle before,
  // compared against one cycle more, so that neither an input port nor the output
  // register reaches the fire vector. A job taken by the frame builder in that cycle
  // voids the compare, because its frame shows in the count only in the next cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      tail_near_q <= 1'b0;
    end else begin
      tail_near_q <= (port_free_in <= 5'(HeldLead + 1)) && !out_pop && !out_valid_next;
    end
  end

  assign tail_near = tail_near_q;

  // Stale window facts of a session in the pipeline
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      logic [2:0] und;
      logic [2:0] ahead;
      und   = 3'(undecided[s]);
      ahead = 3'(fires_ahead[s]);
      if (a_fire_hot[s]) begin
        und   = und + 1'b1;
        ahead = ahead + 1'b1;
      end
      if (c_fire_hot[s]) begin
        und   = und + 1'b1;
        ahead = ahead + 1'b1;
      end
      if (q_valid && q_fire_hot[s]) begin
        und   = und + 1'b1;
        ahead = ahead + 1'b1;
      end
      hazard[s] = a_hazard[s] || c_hazard[s] || (q_valid && q_hazard[s]);
      crowded[s] = (und >= 3'(MaxUndecided));
      live[s] = sess_live[s];
      fire_ok[s] = sess_active[s] && (!msg_held[s] || tail_near) && !hazard[s] && !crowded[s] &&
          !pend[s] && (ahead < 3'(MaxAhead));
      ctrl_ok[s] = (ack_pend[s] || probe_pend[s]) && live[s] && !hazard[s] && !crowded[s] &&
          !pend[s];
      pipe_now[s] = (a_valid && a_hot[s]) || (q_valid && q_hot[s]) ||
          c_hazard[s] ||
          (out_valid && out_job.sid == sid_t'(s) && out_job.kind != JOB_RAW) ||
          (spare_valid && spare_job.sid == sid_t'(s) && spare_job.kind != JOB_RAW);
      fire_staged[s] = (a_valid && a_fire && a_hot[s]) || (q_valid && q_fire && q_hot[s]) ||
          c_fire_hot[s] ||
          (out_valid && !out_ready && out_job.sid == sid_t'(s) && out_job.kind == JOB_FIRE) ||
          (spare_valid && spare_job.sid == sid_t'(s) && spare_job.kind == JOB_FIRE);
    end
  end

  // Register the fire vector a cycle ahead
  // A session taken in this cycle is masked at the register input, because its stage A
  // bits show only in the next cycle. The state, message and frame-event bits that can
  // change at the edge are flops of their own blocks and are applied again at the read.
  always_ff @(posedge clk) begin
    if (rst) begin
      go_q <= '0;
    end else begin
      go_q <= fire_ok & ~(issue ? sel_hot : '0);
    end
  end

  // The held term is applied again too, because the output register can fill and end
  // tail_near at the same edge
  assign fire_go = go_q & sess_active & ~msg_started & ~pend &
      ~(msg_held & ~{CfgSessions{tail_near}});

  // Register the busy sessions with the job taken in this cycle. A session whose job
  // leaves the output register stays busy for one cycle more, which only makes its
  // next fire a follower or holds its handback for that cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_busy <= '0;
    end else begin
      pipe_busy <= pipe_now | (issue ? sel_hot : '0);
    end
  end

  // Pick a control segment, lowest session first, as a two-level tree: the first
  // session of each group of eight, then the first group with one
  always_comb begin
    logic [Groups-1:0] group_any;
    logic [GroupSize-1:0] group_hot[Groups];
    logic [SessIdxW-1:0] group_first[Groups];
    for (int g = 0; g < Groups; g++) begin
      logic [GroupSize-1:0] part;
      part = ctrl_ok[g*GroupSize+:GroupSize];
      group_any[g] = (part != '0);
      group_hot[g] = part & (~part + 1'b1);
      group_first[g] = '0;
      for (int i = GroupSize - 1; i >= 0; i--) begin
        if (part[i]) begin
          group_first[g] = SessIdxW'(i);
        end
      end
    end
    ctrl_any  = 1'b0;
    ctrl_pick = '0;
    ctrl_hot  = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        ctrl_any  = 1'b1;
        ctrl_pick = SessIdxW'(g * GroupSize) + group_first[g];
        ctrl_hot  = CfgSessions'(group_hot[g]) << (g * GroupSize);
      end
    end
  end

  assign ctrl_ack = (ack_pend & ctrl_hot) != '0;

  // Select the request of highest priority
  // A job waits in the spare entry while the frame builder holds the one ahead, so a
  // new job never needs the builder's ready in its own cycle
  assign out_free = !spare_valid;
  assign out_pop = out_valid && out_ready;
  assign resend_live = live[rs_sid] && !hazard[rs_sid] && !crowded[rs_sid] && !pend[rs_sid];
  assign host_first = !raw_valid || $signed(host_order - raw_order) < 0;

  // Take a host segment only when the ring write FIFO has room for its copy behind every
  // payload ahead of it, so that it never waits in the frame builder in front of a fire.
  // The TLS overhead keeps the test independent of the session's mode.
  assign copy_quiet = !(a_valid && a_copy) && !(q_valid && q_copy) &&
      !(c_valid && !c_shadow && c_copy) &&
      !(out_valid && out_copy) && !(spare_valid && spare_copy);
  assign host_room = copy_quiet && (17'(copy_room) >= 17'(host_req.len) + 17'(TlsOverhead));

  always_comb begin
    issue = !q_valid;
    sel_fire = 1'b0;
    sel_resend = 1'b0;
    sel_ctrl = 1'b0;
    sel_host = 1'b0;
    sel_raw = 1'b0;
    if (fire_valid) begin
      sel_fire = 1'b1;
    end else if (rs_valid && resend_live) begin
      sel_resend = 1'b1;
    end else if (ctrl_any) begin
      sel_ctrl = 1'b1;
      // A TLS segment is never built in two variants, so it waits until no frame of
      // its session can still abort
    end else if (host_valid && host_first && host_room && !hazard[host_req.sid] &&
                 !crowded[host_req.sid] && !pend[host_req.sid] &&
                 !(host_req.tls && lead_valid[host_req.sid])) begin
      sel_host = 1'b1;
    end else if (raw_valid) begin
      sel_raw = 1'b1;
    end
    sel_req = '0;
    if (sel_fire) begin
      sel_req = fire_req;
    end else if (sel_resend) begin
      sel_req.kind = JOB_RESEND;
      sel_req.sid = rs_sid;
      sel_req.len = rs_len;
      sel_req.rtx_seq = rs_seq;
      sel_req.rtx_sum = rs_sum;
      sel_req.rtx_slot = rs_slot;
    end else if (sel_ctrl) begin
      sel_req.kind = JOB_CTRL;
      sel_req.sid = sid_t'(ctrl_pick);
      sel_req.keepalive = !ctrl_ack;
    end else if (sel_host) begin
      sel_req = host_req;
    end else begin
      sel_req = raw_req;
    end
  end

  // Decode the session of each request apart, so that the pick of a control segment
  // reaches stage A without being encoded and decoded again
  always_comb begin
    sel_hot = '0;
    if (sel_fire) begin
      sel_hot = CfgSessions'(1) << fire_req.sid;
    end else if (sel_resend) begin
      sel_hot = CfgSessions'(1) << rs_sid;
    end else if (sel_ctrl) begin
      sel_hot = ctrl_hot;
    end else if (sel_host) begin
      sel_hot = CfgSessions'(1) << host_req.sid;
    end
  end

  assign fire_take = issue && sel_fire;
  assign host_take = issue && sel_host;
  assign raw_take  = issue && sel_raw;
  // Drop resends of a stopped session and hand their slots back
  assign rs_ready  = (issue && sel_resend) || (rs_valid && !live[rs_sid]);

  always_ff @(posedge clk) begin
    if (rst) begin
      resend.drop_valid <= 1'b0;
    end else begin
      resend.drop_valid <= rs_valid && !live[rs_sid];
    end
    resend.drop_slot <= rs_slot;
  end

  mz_skid #(
      .Width($bits(sid_t) + $bits(seq_t) + 16 + 16 + 4)
  ) u_resend_in (
      .clk(clk),
      .rst(rst),
      .in_valid(resend.rdy_valid),
      .in_ready(resend.rdy_ready),
      .in_data({resend.rdy_sid, resend.rdy_seq, resend.rdy_len, resend.rdy_sum, resend.rdy_slot}),
      .out_valid(rs_valid),
      .out_ready(rs_ready),
      .out_data({rs_sid, rs_seq, rs_len, rs_sum, rs_slot})
  );

  // Read the header of the request that enters stage A, the waiting one first
  assign pick_any = sel_fire || sel_resend || sel_ctrl || sel_host || sel_raw;
  assign a_free = !a_valid || b_advance;
  assign hdr_re = a_free;
  assign hdr_raddr = q_valid ? q_req.sid : sel_req.sid;

  // Register control requests on entry
  // The timer's session selects the peer window ahead of this register, so the decode into
  // the pending bits waits a cycle. A control segment is never due to the cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      ack_in_valid   <= 1'b0;
      dup_in_valid   <= 1'b0;
      probe_in_valid <= 1'b0;
    end else begin
      ack_in_valid   <= ctrl_ack_valid;
      dup_in_valid   <= ctrl_dup_valid;
      probe_in_valid <= ctrl_probe_valid;
    end
  end

  always_ff @(posedge clk) begin
    ack_in_sid   <= ctrl_ack_sid;
    dup_in_sid   <= ctrl_dup_sid;
    probe_in_sid <= ctrl_probe_sid;
  end

  // Control segment requests
  always_ff @(posedge clk) begin
    if (rst) begin
      ack_pend   <= '0;
      probe_pend <= '0;
    end else begin
      if (issue && sel_ctrl) begin
        if (ctrl_ack) begin
          ack_pend <= ack_pend & ~ctrl_hot;
        end else begin
          probe_pend <= probe_pend & ~ctrl_hot;
        end
      end
      if (ack_in_valid) begin
        ack_pend[ack_in_sid] <= 1'b1;
      end
      if (dup_in_valid) begin
        ack_pend[dup_in_sid] <= 1'b1;
      end
      if (probe_in_valid) begin
        probe_pend[probe_in_sid] <= 1'b1;
      end
    end
  end

  mz_sess_tsclk u_tsclk (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .ts_shift(ts_shift),
      .ts_clock(ts_clock)
  );

  // Stage A buffer: a request enters stage A when it is free, and otherwise waits
  // in an entry of its own. The pick reads only the entry's registered valid, so a
  // stall in stage B or C never reaches it.
  assign sel_hazard = ((sel_req.kind == JOB_HOST_SEG) ||
                       (sel_req.kind == JOB_FIRE && sel_req.spec == SPEC_NONE)) ? sel_hot : '0;
  assign sel_fire_hot = (sel_req.kind == JOB_FIRE) ? sel_hot : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
      q_valid <= 1'b0;
    end else begin
      if (a_free && q_valid) begin
        a_valid <= 1'b1;
        q_valid <= 1'b0;
      end else if (a_free) begin
        a_valid <= sel_fire || sel_resend || sel_ctrl || sel_host || sel_raw;
      end else if (issue) begin
        q_valid <= pick_any;
      end
    end
  end

  // Count a fire's wait on in every stage, so that the frame builder counts it
  // from where the pool left off
  function automatic logic [AgeW-1:0] age_step(input logic [AgeW-1:0] cycles);
    return (cycles == '1) ? cycles : cycles + 1'b1;
  endfunction

  function automatic job_t aged(job_t pending);
    job_t result;
    result = pending;
    result.age = age_step(pending.age);
    return result;
  endfunction

  logic [AgeW-1:0] q_age;
  logic [AgeW-1:0] a_age;
  job_t b_aged;

  // Decode the session and kind of a request as it is registered, because every
  // session's hazard reads them. Only a fire reads its tick, so the tick skips the
  // request pick.
  always_ff @(posedge clk) begin
    if (issue) begin
      q_req <= sel_req;
      q_req.tick <= fire_req.tick;
      q_hot <= sel_hot;
      q_fire <= (sel_req.kind == JOB_FIRE);
      q_copy <= (sel_req.kind == JOB_FIRE) || (sel_req.kind == JOB_HOST_SEG);
      q_hazard <= sel_hazard;
      q_fire_hot <= sel_fire_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (a_free && q_valid) begin
      a_req  <= q_req;
      a_hot  <= q_hot;
      a_fire <= q_fire;
      a_copy <= q_copy;
    end else if (a_free) begin
      a_req <= sel_req;
      a_req.tick <= fire_req.tick;
      a_hot <= sel_hot;
      a_fire <= (sel_req.kind == JOB_FIRE);
      a_copy <= (sel_req.kind == JOB_FIRE) || (sel_req.kind == JOB_HOST_SEG);
    end
  end

  // Ages of the requests in the stage A buffer and in stage A, in registers
  // of their own. Only a fire reads its age, so the age skips the request
  // pick, as the tick does.
  always_ff @(posedge clk) begin
    if (issue) begin
      q_age <= fire_req.age;
    end else begin
      q_age <= age_step(q_age);
    end
  end

  always_ff @(posedge clk) begin
    if (a_free && q_valid) begin
      a_age <= age_step(q_age);
    end else if (a_free) begin
      a_age <= fire_req.age;
    end else begin
      a_age <= age_step(a_age);
    end
  end

  // Hazard of every session, kept in registers of their own so that the request
  // pick reads one flop a session. A checked job in stage A or C holds its session.
  always_ff @(posedge clk) begin
    if (rst) begin
      a_hazard   <= '0;
      a_fire_hot <= '0;
    end else begin
      if (a_free && q_valid) begin
        a_hazard   <= q_hazard;
        a_fire_hot <= q_fire_hot;
      end else if (a_free) begin
        a_hazard   <= sel_hazard;
        a_fire_hot <= sel_fire_hot;
      end
    end
  end

  // Stage C's bits come from its one-hot session and two flags. Vectors of their
  // own would be loaded behind the late advance of stage B, which reaches them
  // through a tree of 128 loads.
  assign c_hazard   = (c_valid && !c_shadow) ? c_hot : '0;
  assign c_fire_hot = (c_valid && !c_shadow && c_fire) ? c_hot : '0;

  // The job builder samples the session state of the job in stage A. The sample is
  // used in the next cycle only if no frame event touched the session in either cycle,
  // because the issued numbers and the views of the frames in flight lag such an event.
  // A sample taken while the high half of snd_nxt still waits for its carry is not used
  // either, which keeps the carry out of the sample.
  always_ff @(posedge clk) begin
    if (rst) begin
      a_fresh <= 1'b0;
    end else begin
      a_fresh <= a_valid && !b_advance &&
          (a_req.kind == JOB_RAW || (!pend[a_req.sid] && !nxt_carry[a_req.sid][0]));
    end
  end

  assign b_ready = a_fresh && (a_req.kind == JOB_RAW || !pend[a_req.sid]);

  // Stage B: build the job from the table
  mz_sess_build u_build (
      .clk(clk),
      .a_req(a_req),
      .hdr_rdata(hdr_rdata),
      .ts_clock(ts_clock),
      .iss_nxt(iss_nxt),
      .iss_ip_id(iss_ip_id),
      .iss_rec(iss_rec),
      .iss_ahead(iss_ahead),
      .snd_una(snd_una),
      .rcv_nxt(rcv_nxt),
      .ts_recent(ts_recent),
      .wnd_edge(wnd_edge),
      .cwnd_edge(cwnd_edge),
      .ring_edge(ring_edge),
      .desc_avail(desc_avail),
      .held_desc(held_desc),
      .msg_held(msg_held),
      .lead_valid(lead_valid),
      .lead_idx(lead_idx),
      .flight(flight),
      .b_job(b_job),
      .b_chk(b_chk)
  );

  // Route B: checked jobs through C, the rest straight out
  always_comb begin
    logic checked_first;
    checked_first = (a_req.kind == JOB_HOST_SEG) || (a_req.kind == JOB_FIRE && a_req.spec == SPEC_NONE);
    b_to_c = a_valid && b_ready && checked_first;
    b_to_out = a_valid && b_ready && !checked_first;
    b_advance = 1'b0;
    if (b_to_c) begin
      b_advance = !c_valid || c_advance;
    end else if (b_to_out) begin
      b_advance = out_free && alloc_ok && !(c_valid && !c_shadow && c_pass) &&
          (!(a_req.kind == JOB_FIRE) || !c_valid || c_advance);
    end
  end

  // Stage C: window, cwnd, ring and descriptor checks
  mz_sess_admit u_admit (
      .chk(c_chk),
      .ok(c_ok),
      .ok_alt(c_ok_alt),
      .reason(c_reason),
      .reason_alt(c_reason_alt)
  );

  always_comb begin
    // With the fire ahead still open, go only when both variants agree
    c_pass = c_valid && !c_shadow && (c_chk.job.has_lead ? (c_ok && c_ok_alt) : c_ok) &&
        live[c_chk.job.sid];
    c_fail = c_valid && !c_shadow && (!live[c_chk.job.sid] ||
        (c_chk.job.has_lead ? (!c_ok && !c_ok_alt) : !c_ok));
    c_drop = c_fail && (c_chk.job.kind != JOB_FIRE || c_ref_ready);
    c_advance = c_shadow || (c_pass && out_free && alloc_ok) || c_drop;
  end

  assign c_ref_valid = c_fail && c_chk.job.kind == JOB_FIRE;
  assign c_ref = '{
          trg: c_chk.job.trg,
          tmpl: c_chk.job.tmpl,
          sid: c_chk.job.sid,
          reason: !live[c_chk.job.sid] ? RSN_SESSION : c_reason
      };

  assign c_ref_early = c_chk.job.early;
  assign c_ref_early_pair = c_chk.job.early_pair;
  assign c_ref_early_id = c_chk.job.early_id;

  assign chk_valid = c_valid && c_shadow;
  assign chk_idx = c_idx;
  assign chk_ok = c_ok;
  assign chk_ok_alt = c_ok_alt;
  assign chk_reason = c_reason;
  assign chk_reason_alt = c_reason_alt;

  assign host_res_valid = (c_valid && !c_shadow && c_chk.job.kind == JOB_HOST_SEG) &&
      ((c_pass && out_free && alloc_ok) || c_drop);
  assign host_res_ok = c_pass;
  assign host_res_window = (c_reason == RSN_PEER_WINDOW) &&
      (!c_chk.job.has_lead || (c_reason_alt == RSN_PEER_WINDOW));

  // Report the end of the last segment of a message, which releases the fires held
  // behind the message
  always_ff @(posedge clk) begin
    if (rst) begin
      tail_end_valid <= 1'b0;
    end else begin
      tail_end_valid <= end_valid && flight[end_idx].kind == JOB_HOST_SEG &&
          flight[end_idx].msg_last;
    end
    tail_end_sid <= flight[end_idx].sid;
  end

  // Follow the fate of the fire ahead
  function automatic job_t resolve(job_t pending, logic valid, flight_idx_t idx, logic abort);
    job_t result;
    result = pending;
    if (valid && pending.has_lead && pending.lead == idx) begin
      result.has_lead = 1'b0;
      if (abort) begin
        result.seq = pending.alt_seq;
        result.ip_id = pending.alt_ip_id;
        result.rec_seq = pending.alt_rec_seq;
        result.ctr_ahead = pending.alt_ctr_ahead;
      end
    end
    return result;
  endfunction

  // A fire of the session that commits while the job waits hands its counters to the
  // template unit, so the job no longer counts them as ahead
  function automatic job_t settle(job_t pending);
    job_t result;
    result = pending;
    if (ctr_commit_valid && pending.kind == JOB_FIRE && pending.sid == ctr_commit_sid) begin
      for (int c = 0; c < AppCtrs; c++) begin
        result.ctr_ahead[c] = pending.ctr_ahead[c] - 2'(ctr_commit_mask[c]);
        result.alt_ctr_ahead[c] = pending.alt_ctr_ahead[c] - 2'(ctr_commit_mask[c]);
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      c_valid  <= 1'b0;
      c_shadow <= 1'b0;
    end else begin
      if (c_advance) begin
        c_valid  <= 1'b0;
        c_shadow <= 1'b0;
      end
      if (b_advance && (b_to_c || a_req.kind == JOB_FIRE)) begin
        c_valid  <= 1'b1;
        c_shadow <= b_to_out;
      end
    end
  end

  // Give the built job its age as it leaves stage A
  always_comb begin
    b_aged = b_job;
    b_aged.age = age_step(a_age);
  end

  // Form the stage C entry from stage B and from itself apart, and let the late
  // advance only pick one. Kept whole, or synthesis shares one lead and counter
  // update between them and puts the advance in front of it.
  (* keep *)check_t c_from_b;
  (* keep *)check_t c_from_c;

  always_comb begin
    c_from_b = b_chk;
    c_from_b.job = settle(resolve(b_aged, res_valid, res_idx, res_abort));
    if (res_valid && res_abort && b_job.has_lead && b_job.lead == res_idx) begin
      c_from_b.end_seq = b_chk.alt_end;
      c_from_b.msg_end = b_chk.alt_msg_end;
    end
    c_from_c = c_chk;
    c_from_c.job = settle(resolve(aged(c_chk.job), res_valid, res_idx, res_abort));
    if (res_valid && res_abort && c_chk.job.has_lead && c_chk.job.lead == res_idx) begin
      c_from_c.end_seq = c_chk.alt_end;
      c_from_c.msg_end = c_chk.alt_msg_end;
    end
  end

  always_ff @(posedge clk) begin
    if (b_advance && (b_to_c || a_req.kind == JOB_FIRE)) begin
      c_chk  <= c_from_b;
      c_hot  <= CfgSessions'(1) << a_req.sid;
      c_fire <= a_fire;
      c_idx  <= alloc_idx;
      c_copy <= a_copy;
    end else if (c_valid) begin
      c_chk <= c_from_c;
    end
  end

  // Output register and frame allocation
  assign alloc_valid = (b_advance && b_to_out) || (c_pass && out_free && alloc_ok);
  assign alloc_job = (b_advance && b_to_out) ? resolve(
      b_aged, res_valid, res_idx, res_abort
  ) : resolve(
      aged(c_chk.job), res_valid, res_idx, res_abort
  );
  assign alloc_checked = !(b_advance && b_to_out && a_req.kind == JOB_FIRE);
  assign alloc_copy = (b_advance && b_to_out) ? a_copy : c_copy;

  assign out_valid_next = out_pop ? (spare_valid || alloc_valid) : (out_valid || alloc_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (out_pop) begin
        out_valid   <= spare_valid;
        spare_valid <= 1'b0;
      end
      if (alloc_valid) begin
        if (!out_valid || out_pop) begin
          out_valid <= 1'b1;
        end else begin
          spare_valid <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop && spare_valid) begin
      out_job  <= settle(aged(spare_job));
      out_idx  <= spare_idx;
      out_copy <= spare_copy;
    end else if (alloc_valid && (!out_valid || out_pop)) begin
      out_job  <= settle(alloc_job);
      out_idx  <= alloc_idx;
      out_copy <= alloc_copy;
    end else if (out_valid) begin
      out_job <= settle(aged(out_job));
    end
    if (alloc_valid && out_valid && !out_pop) begin
      spare_job  <= settle(alloc_job);
      spare_idx  <= alloc_idx;
      spare_copy <= alloc_copy;
    end else if (spare_valid) begin
      spare_job <= settle(aged(spare_job));
    end
  end
endmodule
