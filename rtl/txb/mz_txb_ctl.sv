// Frame sequencing, payload sources, verdicts and results

module mz_txb_ctl
  import mz_pkg::*;
#(
    parameter int unsigned LenW  = 12,
    parameter int unsigned RoomW = 17
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    mz_job_if.dst job,
    mz_tpl_rd_if.dst tpl_rd,
    mz_resend_if.reader resend,
    mz_cfg_if.dst cfg,
    mz_tag_if.dst tag,
    mz_rec_if.txb rec,

    // TLS fire payload of the head frame
    output logic tls_active,
    output sid_t tls_sid,
    output logic tls_rec_slot,
    output logic [TmplLenW-1:0] tls_body_len,
    output logic tls_tag_valid,
    output logic [127:0] tls_tag,
    input logic tls_pt_ready,
    input logic tls_pay_valid,
    input logic [MacDataW-1:0] tls_pay_data,

    // Header slots
    output logic [1:0] slot_load,
    output logic [1:0] slot_capture,
    output logic [1:0] slot_sum_load,
    output logic [1:0] slot_sum_write,
    output logic [1:0][15:0] slot_sum,
    output logic [1:0] slot_late_load,
    output logic [1:0][15:0] slot_late_sum,
    output logic head,
    output seq_t job_seq,
    output logic [15:0] job_ip_id,

    // Staging
    output logic stage_req_valid,
    input logic stage_req_ready,
    output logic stage_req_slot,
    output logic stage_req_tls,
    output logic [HbufAddrW-1:0] stage_req_offset,
    output logic [LenW-1:0] stage_req_len,
    input logic stage_done_valid,
    input logic stage_done_slot,
    input logic stage_done_skip,
    input logic [15:0] stage_done_sum,
    output logic [1:0] slot_stop,
    input logic stage_pay_valid,
    output logic stage_drop_req,
    input logic stage_drop_gone,
    input logic [MacDataW-1:0] stage_pay_data,
    output logic stage_pay_pop,

    // Beat formatter
    output logic startable,
    output job_id_t frame_id,
    output logic [LenW-1:0] frame_pay_len,
    output logic frame_raw,
    output logic frame_fire,
    output logic frame_spec_wait,
    output logic frame_resend,
    output logic frame_copy,
    output job_kind_e frame_kind,
    output sid_t frame_sid,
    output seq_t frame_seq,
    output logic [15:0] frame_pay_sum,
    output ctr_mask_t frame_ctr_mask,
    output logic [47:0] frame_tod,
    output logic verdict_valid,
    output logic verdict_ok,
    output logic kill,
    output logic hold_abort,
    output logic pay_valid,
    output logic [MacDataW-1:0] pay_data,
    input logic pay_pop,
    input logic active,
    input logic gen,
    input logic gen_end,
    input logic gen_abort,
    input logic gen_pass,

    // Head job of a stopped session, or a fire past FIRE_WAIT_LIMIT, dropped
    // without a beat
    output logic drop,
    output logic drop_stale,
    input  logic drop_room,

    // Ring room, the bytes still on their way to the ring writer, the bytes of
    // this cycle's payload beat and whether that beat is pushed
    input logic [15:0] ring_room_bulk,
    input logic ring_room_fire,
    input logic [RoomW-1:0] copy_inflight,
    input logic [3:0] copy_beat,
    input logic copy_ahead
);
  localparam int unsigned Slots = 2;
  localparam int unsigned JobIds = 2 ** JobIdW;

  // Slot state
  logic [Slots-1:0] occ;
  logic [Slots-1:0] gen_done;
  logic [Slots-1:0] info_got;
  logic [Slots-1:0] staged;
  logic [Slots-1:0] skipped;
  logic [Slots-1:0] rd_started;
  logic [Slots-1:0] ring_ok_q;
  logic [Slots-1:0] slot_free;
  job_id_t id_q[Slots];
  job_kind_e kind_q[Slots];
  sid_t sid_q[Slots];
  seq_t seq_q[Slots];
  logic [15:0] pay_len_q[Slots];
  spec_e spec_q[Slots];
  logic [15:0] pay_sum_q[Slots];
  ctr_mask_t ctr_mask_q[Slots];
  logic [47:0] tod_q[Slots];
  logic [3:0] rtx_slot_q[Slots];
  logic [Slots-1:0] stop_q;
  logic [Slots-1:0] desc_need_q;
  logic [Slots-1:0] desc_hold_q;
  logic [Slots-1:0] desc_fail_q;
  logic tail;

  // End of the head job, on the wire or dropped
  logic head_end;
  logic head_abort;
  logic drop_head;
  logic flushing;
  logic flush_start;

  assign head_end   = gen_end || drop;
  assign head_abort = gen_abort || drop;

  // TLS fires: record, tag and the time its GHASH correction was taken.
  // Beat 0 may leave FixLatency - 6 cycles after the correction was taken:
  // six beats to the checksum beat, one cycle from the sum to the header.
  localparam int unsigned TagLead = mz_ghash_pkg::FixLatency - 6;
  logic [Slots-1:0] tls_q;
  logic rec_slot_q[Slots];
  prep_id_t pid_q[Slots];
  logic [Slots-1:0] tag_got;
  localparam int unsigned AgeW = $clog2(mz_ghash_pkg::FixLatency + 1);
  logic [127:0] tag_q[Slots];
  logic [Slots-1:0] tag_take;
  logic [Slots-1:0] tag_now;
  logic pt_done;

  // Plain fires: the template unit has the first payload beat out 10 cycles
  // after it takes the preparation, at age 8, so beat 0 may be formed at age 2
  // and the payload is in by the checksum beat
  localparam int unsigned PayLead = 2;
  logic [Slots-1:0] pay_lead;

  // Prepare IDs: preparations seen, the age of the latest, and its tag and
  // sum once they are in
  prep_round_t prep_seen[PrepIds];
  logic [PrepIds-1:0] prep_fix;
  logic [PrepIds-1:0][AgeW-1:0] prep_age;
  logic [PrepIds-1:0] prep_done;
  logic [PrepIds-1:0] prep_arrive;
  logic [PrepIds-1:0] prep_stale;
  logic [127:0] prep_tag[PrepIds];
  logic [15:0] prep_sum[PrepIds];
  prep_id_t job_pid;
  logic job_prepared;
  prep_id_t take_pid[Slots];

  // Outcome of each job's frame, known at its checksum beat or its end
  logic [JobIds-1:0] lead_known;
  logic [JobIds-1:0] lead_aborted;
  logic alt_wait;
  logic use_alt;
  logic lead_doomed;
  logic [JobIds-1:0] verdict_seen;
  logic [JobIds-1:0] verdict_pass;

  // A header-speculative fire with a failed verdict aborts by its checksum beat
  // for certain. Its follower takes the other variant at once, so that the
  // follower's correction runs while the aborted frame is still on the wire.
  always_comb begin
    lead_doomed = 1'b0;
    for (int i = 0; i < Slots; i++) begin
      if (occ[i] && !gen_done[i] && (id_q[i] == job.alt_lead_id) && (kind_q[i] == JOB_FIRE) &&
          (spec_q[i] == SPEC_HEADER) && verdict_seen[id_q[i]] && !verdict_pass[id_q[i]]) begin
        lead_doomed = 1'b1;
      end
    end
  end

  assign alt_wait = job.alt_valid && !lead_known[job.alt_lead_id] && !lead_doomed;
  assign use_alt  = job.alt_valid && (lead_aborted[job.alt_lead_id] || lead_doomed);

  // The tag registers pick their variant with a copy of their own, so that
  // their 256 selects do not load the pick of the other fields
  (* keep *) logic tag_alt;

  assign tag_alt = job.alt_valid && (lead_aborted[job.alt_lead_id] || lead_doomed);
  assign job_seq = use_alt ? job.alt_seq : job.seq;
  assign job_ip_id = use_alt ? job.alt_ip_id : job.ip_id;

  // A fire is taken once the latest requests of both its variants have been
  // taken, which keeps the pick of the variant off the handshake
  assign job_pid = use_alt ? job.prep_alt_id : job.prep_id;
  assign job_prepared = (prep_seen[job.prep_id] == job.prep_round) &&
      (!job.alt_valid || (prep_seen[job.prep_alt_id] == job.prep_alt_round));

  // Only the slot parity of the second variant's record is needed here
  logic unused_alt_rec;
  assign unused_alt_rec = ^job.alt_rec_seq[RecW-1:1];

  // Flag each ID a cycle before its tag is due, so that only the tag port's
  // valid and ID are left in front of the wide loads of an arrival
  logic [PrepIds-1:0] prep_due;

  always_ff @(posedge clk) begin
    if (rst) begin
      prep_due <= '0;
    end else begin
      for (int p = 0; p < PrepIds; p++) begin
        prep_due[p] <= !(tpl_rd.prep_taken && (tpl_rd.prep_id == prep_id_t'(p))) &&
            prep_fix[p] && !prep_done[p] && (prep_age[p] == AgeW'(mz_ghash_pkg::FixLatency - 2));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PrepIds; p++) begin
      prep_arrive[p] = tag.valid && (tag.id == job_id_t'(p)) && prep_due[p];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < PrepIds; p++) begin
        prep_seen[p] <= '0;
      end
      prep_fix  <= '0;
      prep_done <= '0;
    end else begin
      for (int p = 0; p < PrepIds; p++) begin
        if (tpl_rd.prep_taken && (tpl_rd.prep_id == prep_id_t'(p))) begin
          prep_seen[p] <= prep_seen[p] + 1'b1;
          prep_fix[p]  <= tpl_rd.prep_tls;
          prep_done[p] <= 1'b0;
        end else if (prep_arrive[p]) begin
          prep_done[p] <= 1'b1;
        end
      end
    end
  end

  // Start every age at its limit, so that a fire that was never prepared
  // waits for nothing
  always_ff @(posedge clk) begin
    for (int p = 0; p < PrepIds; p++) begin
      if (rst) begin
        prep_age[p] <= '1;
      end else if (tpl_rd.prep_taken && (tpl_rd.prep_id == prep_id_t'(p))) begin
        prep_age[p] <= '0;
      end else if (prep_age[p] != '1) begin
        prep_age[p] <= prep_age[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PrepIds; p++) begin
      if (prep_arrive[p]) begin
        prep_tag[p]   <= tag.gcm_tag;
        prep_sum[p]   <= tag.tcp_sum;
        prep_stale[p] <= tag.stale;
      end
    end
  end

  // Accept jobs into the tail slot, a second variant once its lead is decided.
  // A slot takes its next job in the cycle it frees.
  logic [Slots-1:0] slot_open;
  logic tail_open;
  logic accept;
  logic job_fire;
  logic job_staged;

  assign slot_open = ~occ | slot_free;
  assign tail_open = slot_open[tail];
  assign job_fire = (job.kind == JOB_FIRE);
  assign job_staged = (job.kind == JOB_HOST_SEG) || (job.kind == JOB_RAW);
  assign job.ready = init_done && tail_open && !alt_wait &&
      (!job_fire || (tpl_rd.req_ready && job_prepared)) && (!job_staged || stage_req_ready);
  assign accept = job.valid && job.ready;

  // Request the prepared payload with the job
  assign tpl_rd.req_valid = job.valid && init_done && tail_open && !alt_wait && job_fire &&
      job_prepared;
  assign tpl_rd.req_id = job_pid;
  assign tpl_rd.req_tmpl = job.tmpl;
  assign tpl_rd.req_sid = job.sid;

  // Stage host segments and raw frames. A TLS segment is realigned by the
  // offset of its first byte from a ciphertext block boundary, and the
  // ciphertext starts after the 5 header bytes.
  assign stage_req_valid = accept && job_staged;
  assign stage_req_slot = tail;
  assign stage_req_tls = (job.kind == JOB_HOST_SEG) && (job.mode != MODE_TCP);
  assign stage_req_offset = stage_req_tls ? HbufAddrW'(job.rec_off) - HbufAddrW'(5) :
      job.hbuf_offset;
  assign stage_req_len = LenW'(job.pay_len);

  // Template info returns in request order
  logic info_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy outputs of the queues are not needed, so they stay open
  logic info_empty;
  logic info_full;
  logic [1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mz_fifo #(
      .Width(1),
      .Depth(Slots)
  ) u_info_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (accept && job_fire),
      .wdata(tail),
      .pop  (tpl_rd.info_valid),
      .rdata(info_slot),
      .empty(info_empty),
      .full (info_full),
      .count(info_count)
  );

  // Payload sums for the TCP checksum. A free tail slot writes the offered
  // job's sum in every cycle, taken or not, so that the late accept only
  // reaches the valid bit. The slot is written again in the cycle it loads.
  // The tag of a TLS fire is looked up for both variants, and the variant's
  // pick comes last.
  prep_id_t offer_id[2];
  // Arrivals for the offered job and for each slot are decoded from the tag
  // port apart, so that the wide loads of the ID buffers stay off these picks
  (* keep *) logic [1:0] offer_arrive;
  (* keep *) logic [Slots-1:0] slot_arrive;
  logic [1:0] offer_stale;
  logic [1:0][15:0] offer_tag_sum;
  logic [15:0] offer_sum;

  assign offer_id[0] = job.prep_id;
  assign offer_id[1] = job.prep_alt_id;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      offer_arrive[v]  = tag.valid && (tag.id == job_id_t'(offer_id[v])) && prep_due[offer_id[v]];
      offer_stale[v]   = offer_arrive[v] ? tag.stale : prep_stale[offer_id[v]];
      offer_tag_sum[v] = '0;
      if (job_fire && (job.mode != MODE_TCP) && (prep_done[offer_id[v]] || offer_arrive[v]) &&
          !offer_stale[v]) begin
        offer_tag_sum[v] = offer_arrive[v] ? tag.tcp_sum : prep_sum[offer_id[v]];
      end
    end
    offer_sum = (job.kind == JOB_RESEND) ? job.pay_sum : offer_tag_sum[use_alt];
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      slot_load[i] = accept && (tail == 1'(i));
      slot_sum_load[i] = 1'b0;
      slot_sum[i] = '0;
      if (slot_load[i] && (job.kind == JOB_RESEND)) begin
        slot_sum_load[i] = 1'b1;
      end else if (slot_load[i] && (job.kind == JOB_CTRL)) begin
        slot_sum_load[i] = 1'b1;
      end else if (tpl_rd.info_valid && (info_slot == 1'(i)) && !tls_q[i]) begin
        slot_sum_load[i] = 1'b1;
        slot_sum[i] = tpl_rd.info_sum;
      end else if (tag_take[i] && !(tag_now[i] ? tag.stale : prep_stale[take_pid[i]])) begin
        slot_sum_load[i] = 1'b1;
        slot_sum[i] = tag_now[i] ? tag.tcp_sum : prep_sum[take_pid[i]];
      end else if (stage_done_valid && (stage_done_slot == 1'(i)) && (kind_q[i] == JOB_HOST_SEG)) begin
        slot_sum_load[i] = 1'b1;
        slot_sum[i] = stage_done_sum;
      end
      slot_sum_write[i] = slot_sum_load[i];
      if (slot_open[i]) begin
        slot_sum_write[i] = job.valid && (tail == 1'(i));
        slot_sum[i] = offer_sum;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      slot_arrive[i] = tag.valid && (tag.id == job_id_t'(pid_q[i])) && prep_due[pid_q[i]];
    end
  end

  // Template and tag sums, which also go straight to the checksum. A tag
  // that arrives with the job's accept goes by the payload sum, so only an
  // occupied slot is looked at here.
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      slot_late_load[i] = (tpl_rd.info_valid && (info_slot == 1'(i)) && !tls_q[i]) ||
          (!slot_open[i] && tls_q[i] && !tag_got[i] && slot_arrive[i] && !tag.stale);
      slot_late_sum[i] = tls_q[i] ? tag.tcp_sum : tpl_rd.info_sum;
    end
  end

  // Head slot view
  job_kind_e head_kind;
  logic head_copy;
  logic [Slots-1:0] slot_copy;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      slot_copy[i] = ((kind_q[i] == JOB_FIRE) || (kind_q[i] == JOB_HOST_SEG)) &&
          (pay_len_q[i] != '0);
    end
  end

  assign head_kind = kind_q[head];
  assign head_copy = slot_copy[head];
  assign frame_id = id_q[head];
  assign frame_pay_len = LenW'(pay_len_q[head]);
  assign frame_raw = (head_kind == JOB_RAW);
  assign frame_fire = (head_kind == JOB_FIRE);
  assign frame_spec_wait = frame_fire && (spec_q[head] == SPEC_HEADER);
  assign frame_resend = (head_kind == JOB_RESEND);
  assign frame_copy = head_copy;

  always_ff @(posedge clk) begin
    if (rst) begin
      lead_known   <= '0;
      lead_aborted <= '0;
    end else begin
      for (int v = 0; v < JobIds; v++) begin
        if ((head_end || gen_pass) && (frame_id == JobIdW'(v))) begin
          lead_known[v]   <= 1'b1;
          lead_aborted[v] <= head_abort;
        end else if (accept && (job.id == JobIdW'(v))) begin
          lead_known[v]   <= 1'b0;
          lead_aborted[v] <= 1'b0;
        end
      end
    end
  end

  // Verdicts by job ID
  always_ff @(posedge clk) begin
    if (rst) begin
      verdict_seen <= '0;
    end else begin
      for (int v = 0; v < JobIds; v++) begin
        if (job.go_valid && (job.go_id == JobIdW'(v))) begin
          verdict_seen[v] <= 1'b1;
        end else if (head_end && (frame_id == JobIdW'(v))) begin
          verdict_seen[v] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job.go_valid) begin
      verdict_pass[job.go_id] <= job.go_ok;
    end
  end

  assign verdict_valid = verdict_seen[frame_id];
  assign verdict_ok = verdict_pass[frame_id];

  // Kill switch of each slot's session, one cycle old, so that a new head
  // never sees the kill of the frame before it
  logic [63:0] kill_vec;
  logic [Slots-1:0] kill_q;

  assign kill_vec = 64'(cfg.kill_sess);

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (rst) begin
        kill_q[i] <= 1'b0;
      end else if (slot_capture[i]) begin
        kill_q[i] <= cfg.kill_all || kill_vec[job.sid];
      end else begin
        kill_q[i] <= cfg.kill_all || kill_vec[sid_q[i]];
      end
    end
  end

  assign kill = kill_q[head];

  // A fire that fails its verdict early runs to its checksum beat while a fire
  // of its session waits behind it or in the session unit, so that the
  // follower's variant for the abort is prepared by the time the port is free
  logic [(1 << $bits(sid_t))-1:0] follow_vec;

  assign follow_vec = $bits(follow_vec)'(job.follow);

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_abort <= 1'b0;
    end else begin
      hold_abort <= (occ[!head] && !gen_done[!head] && (kind_q[!head] == JOB_FIRE) &&
                     (sid_q[!head] == sid_q[head])) ||
          (job.valid && job_fire && (job.sid == sid_q[head])) || follow_vec[sid_q[head]];
    end
  end

  // Drop the template data of an aborted fire, unless a TLS record has
  // already taken all of it
  assign tpl_rd.data_flush = head_end && head_abort && frame_fire && !pt_done;

  always_ff @(posedge clk) begin
    if (rst || head_end) begin
      pt_done <= 1'b0;
    end else if (tpl_rd.data_valid && tpl_rd.data_ready && tpl_rd.last) begin
      pt_done <= 1'b1;
    end
  end

  // Tags return by prepare ID at a fixed distance from their corrections. A
  // TLS fire takes its tag from the ID's buffer when it is taken, or as it
  // arrives. The ID is not prepared again before the tag is in.
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      take_pid[i] = slot_load[i] ? job_pid : pid_q[i];
      if (slot_load[i]) begin
        tag_now[i] = prep_arrive[job_pid];
        tag_take[i] = job_fire && (job.mode != MODE_TCP) &&
            (prep_done[job_pid] || prep_arrive[job_pid]);
      end else begin
        tag_now[i]  = slot_arrive[i];
        tag_take[i] = occ[i] && tls_q[i] && !tag_got[i] && slot_arrive[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_got <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (slot_load[i]) begin
          tag_got[i] <= tag_take[i];
        end else if (tag_take[i]) begin
          tag_got[i] <= 1'b1;
        end
      end
    end
  end

  // A free tail slot writes the offered fire's tag in every cycle, as with the
  // payload sums, and tag_got alone waits for the accept. An occupied slot
  // takes its tag only as it arrives.
  logic [1:0][127:0] offer_tag;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      offer_tag[v] = offer_arrive[v] ? tag.gcm_tag : prep_tag[offer_id[v]];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (slot_open[i]) begin
        tag_q[i] <= offer_tag[tag_alt];
      end else if (tls_q[i] && !tag_got[i] && slot_arrive[i]) begin
        tag_q[i] <= tag.gcm_tag;
      end
    end
  end

  // Remember the lead of a waiting plain fire, because its ID may be prepared
  // again for another fire before the port frees
  always_ff @(posedge clk) begin
    if (rst) begin
      pay_lead <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (slot_capture[i]) begin
          pay_lead[i] <= 1'b0;
        end else if (occ[i] && (prep_age[pid_q[i]] >= AgeW'(PayLead))) begin
          pay_lead[i] <= 1'b1;
        end
      end
    end
  end

  assign tls_active = occ[head] && frame_fire && tls_q[head];
  assign tls_sid = sid_q[head];
  assign tls_rec_slot = rec_slot_q[head];
  assign tls_body_len = TmplLenW'(pay_len_q[head] - 16'(TlsOverhead));
  // Hand the head's tag to the record in the cycle it arrives, because the
  // first record beat of a body of 6 bytes or less holds tag bytes and is due
  // at the checksum beat
  logic head_tag_now;

  assign head_tag_now = occ[head] && tls_q[head] && !tag_got[head] && slot_arrive[head];
  assign tls_tag_valid = tag_got[head] || head_tag_now;
  assign tls_tag = tag_got[head] ? tag_q[head] : tag.gcm_tag;

  // The record's keystream may be rebuilt once the frame has read it
  assign rec.read_done = head_end && !head_abort && tls_active;
  assign rec.read_done_sid = sid_q[head];

  logic unused_tag;
  assign unused_tag = tag.alt;

  // Payload source of the head frame
  always_comb begin
    unique case (head_kind)
      JOB_FIRE: begin
        pay_valid = tls_q[head] ? tls_pay_valid : tpl_rd.data_valid;
        pay_data  = tls_q[head] ? tls_pay_data : tpl_rd.data;
      end
      JOB_RESEND: begin
        pay_valid = resend.data_valid;
        pay_data  = resend.data;
      end
      default: begin
        pay_valid = stage_pay_valid;
        pay_data  = stage_pay_data;
      end
    endcase
  end

  assign tpl_rd.data_ready = frame_fire && (tls_q[head] ? tls_pt_ready : pay_pop);
  assign resend.data_ready = pay_pop && frame_resend;
  assign stage_pay_pop = pay_pop && !frame_fire && !frame_resend;

  // Resend reads, one at a time, oldest slot first
  logic rd_busy;
  logic [Slots-1:0] rd_cand;
  logic rd_sel;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      rd_cand[i] = occ[i] && !gen_done[i] && (kind_q[i] == JOB_RESEND) && !rd_started[i];
    end
  end

  assign rd_sel = rd_cand[head] ? head : !head;
  assign resend.rd_start = !rd_busy && (rd_cand != '0);
  assign resend.rd_slot = rtx_slot_q[rd_sel];
  assign resend.rd_done = head_end && frame_resend;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_busy <= 1'b0;
    end else if (resend.rd_start) begin
      rd_busy <= 1'b1;
    end else if (resend.rd_done) begin
      rd_busy <= 1'b0;
    end
  end

  // Ring copy of the payload as it is sent
  assign frame_sid = sid_q[head];
  assign frame_seq = seq_q[head];
  assign frame_pay_sum = pay_sum_q[head];
  assign frame_ctr_mask = ctr_mask_q[head];
  assign frame_tod = tod_q[head];
  assign frame_kind = head_kind;

  // Ring room left for the next job once the taken jobs have copied their payloads. The
  // frame on the wire counts whole, although part of it already sits in the FIFO. No room
  // is shown while the next job would find no free slot, so that a host segment is only
  // taken when it can move on at once and never holds a fire back in the session unit.
  // Every outcome of this cycle's job and of this cycle's payload beat is worked out, and
  // the job's accept and the beat's push pick one at the end, because both settle late.
  localparam int unsigned DiffW = RoomW + 3;

  // Sum of two words and a carry by a parallel prefix tree. Synthesis keeps
  // the tree, where it would build a ripple adder from a plain sum on these
  // late paths.
  function automatic logic [DiffW-1:0] prefix_add(input logic [DiffW-1:0] a,
                                                  input logic [DiffW-1:0] b, input logic carry);
    logic [DiffW-1:0] gen_bits;
    logic [DiffW-1:0] prop;
    logic [DiffW-1:0] half;
    logic [DiffW-1:0] next_gen_bits;
    logic [DiffW-1:0] next_prop;
    half = a ^ b;
    gen_bits = a & b;
    prop = half;
    gen_bits[0] = gen_bits[0] | (prop[0] & carry);
    for (int span = 1; span < DiffW; span = span * 2) begin
      next_gen_bits = gen_bits;
      next_prop = prop;
      for (int i = span; i < DiffW; i++) begin
        next_gen_bits[i] = gen_bits[i] | (prop[i] & gen_bits[i-span]);
        next_prop[i] = prop[i] & prop[i-span];
      end
      gen_bits = next_gen_bits;
      prop = next_prop;
    end
    return half ^ {gen_bits[DiffW-2:0], carry};
  endfunction

  // One carry-save step. The free low bit of the carry word takes a 1.
  function automatic logic [1:0][DiffW-1:0] save_add(
      input logic [DiffW-1:0] a, input logic [DiffW-1:0] b, input logic [DiffW-1:0] c);
    logic [1:0][DiffW-1:0] result;
    logic [DiffW-2:0] majority;
    majority  = (DiffW - 1)'((a & b) | (a & c) | (b & c));
    result[0] = a ^ b ^ c;
    result[1] = {majority, 1'b1};
    return result;
  endfunction

  // Room in the ring copy FIFO less the bytes in flight, this cycle's beat,
  // the payloads of both slots and a job's payload, 0 when none is left. Each
  // subtrahend enters inverted, the four carry-save steps add 4 in their free
  // low bits, and the carry into the prefix sum adds one more, so bulk less
  // the bytes less one gives the sign apart from the room itself. The late
  // terms enter last.
  function automatic logic [15:0] room_after(
      input logic [15:0] bulk, input logic [RoomW-1:0] base, input logic [15:0] first_len,
      input logic [15:0] second_len, input logic [3:0] beat_bytes, input logic [15:0] job_len);
    logic [1:0][DiffW-1:0] step_one;
    logic [1:0][DiffW-1:0] step_two;
    logic [1:0][DiffW-1:0] step_three;
    logic [1:0][DiffW-1:0] step_four;
    logic [DiffW-1:0] short_by_one;
    logic [15:0] room;
    step_one = save_add(~DiffW'(base), ~DiffW'(first_len), ~DiffW'(second_len));
    step_two = save_add(step_one[0], step_one[1], DiffW'(bulk));
    step_three = save_add(step_two[0], step_two[1], ~DiffW'(beat_bytes));
    step_four = save_add(step_three[0], step_three[1], ~DiffW'(job_len));
    short_by_one = prefix_add(step_four[0], step_four[1], 1'b0);
    room = 16'(prefix_add(step_four[0], step_four[1], 1'b1));
    return short_by_one[DiffW-1] ? 16'd0 : room;
  endfunction

  logic [Slots-1:0][15:0] slot_copy_len;
  logic [15:0] job_copy_len;
  logic job_copies;
  logic free_kept;
  logic free_taken;
  // Keep every room whole, or synthesis shares logic between them and feeds
  // the late picks into their carry chains. The room with the job's payload
  // counts its whole length, and the job's kind only picks it at the end,
  // because the kind decode drives many loads.
  (* keep *) logic [1:0][15:0] room_alone;
  (* keep *) logic [1:0][15:0] room_with_job;
  (* keep *) logic [1:0][15:0] room_kept;
  (* keep *) logic [1:0][15:0] room_taken;

  // Keep each slot's copy length in a register of its own, set with the job
  // and cleared as the slot frees, so that the rooms start from registers
  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (rst) begin
        slot_copy_len[i] <= '0;
      end else if (slot_load[i]) begin
        slot_copy_len[i] <= job_copy_len;
      end else if (slot_free[i]) begin
        slot_copy_len[i] <= '0;
      end
    end
  end

  assign job_copies = job_fire || (job.kind == JOB_HOST_SEG);
  assign job_copy_len = job_copies ? job.pay_len : '0;
  assign free_kept = !(occ[tail] && !slot_free[tail]);
  assign free_taken = !(occ[!tail] && !slot_free[!tail]);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      room_alone[b] = room_after(
        ring_room_bulk,
        copy_inflight,
        slot_copy_len[0],
        slot_copy_len[1],
        (b == 1) ? copy_beat : '0,
        '0
      );
      room_with_job[b] = room_after(
        ring_room_bulk,
        copy_inflight,
        slot_copy_len[0],
        slot_copy_len[1],
        (b == 1) ? copy_beat : '0,
        job.pay_len
      );
      room_kept[b] = free_kept ? room_alone[b] : '0;
      room_taken[b] = free_taken ? (job_copies ? room_with_job[b] : room_alone[b]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      job.copy_room <= '0;
    end else begin
      job.copy_room <= accept ? room_taken[copy_ahead] : room_kept[copy_ahead];
    end
  end

  // Ring room for a whole payload, judged on the previous cycle's room. A beat
  // pushed in this cycle counts as 8 bytes, which keeps its byte count off
  // this path.
  function automatic logic room_for(input logic [15:0] len, input logic fire, input logic copy);
    return !copy ||
        (RoomW'(ring_room_bulk) >= copy_inflight + RoomW'(MacDataW / 8) + RoomW'(len)) ||
        (fire && ring_room_fire && (copy_inflight == '0) && !(pay_pop && head_copy));
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (slot_load[i]) begin
        ring_ok_q[i] <= room_for(job.pay_len, job_fire,
                                 (job_fire || (job.kind == JOB_HOST_SEG)) && (job.pay_len != '0));
      end else begin
        ring_ok_q[i] <= room_for(pay_len_q[i], kind_q[i] == JOB_FIRE, slot_copy[i]);
      end
    end
  end

  // A fire goes ahead of a host segment or raw frame of another session that
  // has not started. The head waits while such a fire is offered with a slot
  // free or freeing, and the fire takes the head as it is taken, or, if it
  // was taken earlier, between frames.
  logic head_idle;
  logic fire_offered;
  logic fire_behind;
  logic hold_head;
  logic swap;

  job_kind_e yield_kind;
  sid_t yield_sid;
  logic offered_other;
  logic behind_other;

  function automatic logic other_session(input job_kind_e kind, input sid_t head_sid,
                                         input sid_t sid);
    return (kind == JOB_RAW) || (sid != head_sid);
  endfunction

  assign yield_kind = kind_q[head];
  assign yield_sid = sid_q[head];

  assign offered_other = other_session(yield_kind, yield_sid, job.sid);
  assign behind_other = other_session(yield_kind, yield_sid, sid_q[!head]);

  assign head_idle = occ[head] && !gen_done[head] && !active && !flushing && !flush_start &&
      ((yield_kind == JOB_HOST_SEG) || (yield_kind == JOB_RAW));
  assign fire_offered = job.valid && job_fire && !job.desc_wait && tail_open && offered_other;
  assign fire_behind = occ[!head] && !gen_done[!head] && (kind_q[!head] == JOB_FIRE) &&
      !desc_hold_q[!head] && behind_other;
  assign hold_head = head_idle && (fire_offered || fire_behind);
  // A head that ends in this cycle moves the head on its own, and a fire taken
  // beside it is then the next head already. Swapping as well would move the
  // head twice and hold the tail, which parts the pointers.
  assign swap = head_idle && !head_end &&
      ((accept && job_fire && !job.desc_wait && offered_other) || fire_behind);

  // The template unit has a fire's first payload beat out 7 cycles after its
  // request at the earliest. A TLS record beat is formed a cycle after its
  // plaintext, so a TLS fire whose payload starts in the checksum beat starts
  // 2 cycles after its request. A plain fire is in time from the cycle after.
  logic [Slots-1:0] req_lead;
  logic [Slots-1:0] pay_at_csum;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_lead <= '0;
    end else begin
      req_lead <= occ & ~slot_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (slot_capture[i]) begin
        pay_at_csum[i] <= !job.ts_en && !job.vlan_en;
      end
    end
  end

  // Count the wait of each slot's fire on from the wait that it brings with
  // it, and mark it late at FIRE_WAIT_LIMIT, as the session unit's fire pool
  // does. A free tail slot takes the offered job's wait in every cycle, as
  // with its other fields.
  logic [15:0] wait_limit;
  logic [15:0] fire_wait[Slots];
  logic [Slots-1:0] late_q;

  function automatic logic [15:0] wait_step(input logic [15:0] cycles);
    return (cycles == '1) ? cycles : cycles + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    wait_limit <= cfg.fire_wait_limit;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (slot_capture[i]) begin
        fire_wait[i] <= wait_step(job.age);
        late_q[i] <= wait_step(job.age) >= wait_limit;
      end else begin
        fire_wait[i] <= wait_step(fire_wait[i]);
        late_q[i] <= wait_step(fire_wait[i]) >= wait_limit;
      end
    end
  end

  // Start condition of the head frame
  always_comb begin
    startable = cfg.enable && occ[head] && !gen_done[head] && !hold_head && !stop_q[head];
    unique case (head_kind)
      JOB_FIRE: begin
        // A fire starts before it is late, and once its payload, or its tag
        // and sum, will be in by the checksum beat
        startable = startable && !late_q[head] && !desc_hold_q[head] && ring_ok_q[head] &&
            (tls_q[head] ? ((req_lead[head] || !pay_at_csum[head]) && (tag_got[head] ||
             (prep_fix[pid_q[head]] && (prep_age[pid_q[head]] >= AgeW'(TagLead))))) :
             (pay_lead[head] || (prep_age[pid_q[head]] >= AgeW'(PayLead))));
      end
      JOB_HOST_SEG: startable = startable && staged[head] && !skipped[head] && ring_ok_q[head];
      JOB_RAW: startable = startable && staged[head] && stage_pay_valid;
      JOB_RESEND: startable = startable && rd_started[head] && (resend.data_valid || resend.dry);
      default: startable = startable;
    endcase
  end

  // Follow the DESC verdict of each slot's waiting fire, which may come before the
  // fire is taken into the slot. A pass lets the frame start, and a fail drops it.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      logic pass_now;
      logic fail_now;
      pass_now = (job.go_valid && (job.go_id == id_q[i]) && job.go_ok) ||
          (verdict_seen[id_q[i]] && verdict_pass[id_q[i]]);
      fail_now = (job.go_valid && (job.go_id == id_q[i]) && !job.go_ok) ||
          (verdict_seen[id_q[i]] && !verdict_pass[id_q[i]]);
      if (rst) begin
        desc_need_q[i] <= 1'b0;
        desc_hold_q[i] <= 1'b0;
        desc_fail_q[i] <= 1'b0;
      end else if (slot_capture[i]) begin
        desc_need_q[i] <= job_fire && job.desc_wait;
        desc_hold_q[i] <= job_fire && job.desc_wait;
        desc_fail_q[i] <= 1'b0;
      end else begin
        desc_hold_q[i] <= desc_hold_q[i] && !pass_now;
        desc_fail_q[i] <= desc_need_q[i] && (desc_fail_q[i] || fail_now);
      end
    end
  end

  // Follow the stop of each slot's session. Raw frames belong to no session.
  logic [2**SidW-1:0] stop_vec;

  assign stop_vec = (2 ** SidW)'(job.stop);

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (rst) begin
        stop_q[i] <= 1'b0;
      end else if (slot_capture[i]) begin
        stop_q[i] <= (job.kind != JOB_RAW) && stop_vec[job.sid];
      end else begin
        stop_q[i] <= (kind_q[i] != JOB_RAW) && stop_vec[sid_q[i]];
      end
    end
  end

  // Drop the head job of a stopped session, or a late fire, before it starts.
  // A host segment that the staging buffer has not begun is skipped there
  // unread and unsealed. One that it has begun is staged, then dropped from the staged
  // queue unread. A resend waits for its read, so that the ring manager sees
  // the read end. A speculative fire, or one that waits for its DESC verdict,
  // waits for the verdict, which could otherwise arrive after the drop and be
  // taken for the next job with the same ID.
  assign slot_stop = stop_q;
  assign drop_head = occ[head] && !gen_done[head] && !active && (stop_q[head] || skipped[head] ||
      flushing || (frame_fire && (late_q[head] || desc_fail_q[head])));
  assign drop_stale = frame_fire && late_q[head] && !stop_q[head] && !desc_fail_q[head];
  assign flush_start = drop_head && (head_kind == JOB_HOST_SEG) && staged[head] && !skipped[head];
  assign stage_drop_req = flush_start;

  always_comb begin
    drop = 1'b0;
    if (drop_head && drop_room) begin
      unique case (head_kind)
        JOB_HOST_SEG: drop = staged[head] && (skipped[head] || stage_drop_gone);
        JOB_RESEND: drop = rd_started[head];
        JOB_FIRE: drop = !(frame_spec_wait || desc_need_q[head]) || verdict_valid;
        default: drop = 1'b1;
      endcase
    end
  end

  // Keep a started drop going, so that the staging buffer never stops part
  // way through a segment
  always_ff @(posedge clk) begin
    if (rst) begin
      flushing <= 1'b0;
    end else if (drop) begin
      flushing <= 1'b0;
    end else if (flush_start) begin
      flushing <= 1'b1;
    end
  end

  // A free tail slot captures the offered job's fields in every cycle, so
  // that the late accept only reaches the state bits. Nothing reads a free
  // slot's fields.
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      slot_capture[i] = slot_open[i] && (tail == 1'(i));
    end
  end

  // Port counts
  // A taken frame counts its header and payload beats. The head adds the cycles
  // that a fire still waits for its tag or payload lead, and the beats that it has
  // sent come off. A frame still before its checksum beat is undecided.
  localparam int unsigned BeatW = 9;
  localparam int unsigned CountW = 5;
  localparam int unsigned CsumBeats = 7;
  localparam int unsigned HdrPlain = 54;
  localparam int unsigned TsOption = 12;
  localparam int unsigned VlanTag = 4;

  logic [BeatW-1:0] beats_q[Slots];
  logic [BeatW-1:0] sent_q;
  logic [Slots-1:0] passed_q;
  logic [BeatW-1:0] job_beats;
  logic [BeatW-1:0] head_wait;
  logic [Slots-1:0] undecided;
  logic [BeatW-1:0] whole_left[Slots];
  logic [BeatW-1:0] short_left[Slots];
  logic [BeatW+1:0] whole_sum;
  logic [BeatW+1:0] short_sum;
  logic [BeatW+1:0] whole_taken;
  (* keep *) logic [BeatW+1:0] whole_base;
  (* keep *) logic [BeatW+1:0] short_base;
  logic [BeatW+1:0] short_taken;
  logic last_slot;
  logic last_undecided;

  function automatic logic [CountW-1:0] port_count(input logic [BeatW+1:0] beats);
    if (beats == '0) begin
      return '0;
    end
    return (beats > (BeatW + 2)'(2 ** CountW)) ? '1 : CountW'(beats - 1'b1);
  endfunction

  // Count the offered job's beats as the payload's whole beats plus a small
  // term for the header and the payload's last bytes. The term comes from the
  // late header flags and is added last.
  localparam int unsigned LaneBits = $clog2(MacDataW / 8);
  localparam int unsigned TailW = 4;

  logic [BeatW-1:0] job_whole;
  logic [TailW-1:0] job_tail;

  always_comb begin
    logic [7:0] hdr_bytes;
    logic [7:0] tail_bytes;
    hdr_bytes = '0;
    if (job.kind != JOB_RAW) begin
      hdr_bytes = 8'(HdrPlain) + (job.ts_en ? 8'(TsOption) : '0) + (job.vlan_en ? 8'(VlanTag) : '0);
    end
    tail_bytes = hdr_bytes + 8'(job.pay_len[LaneBits-1:0]) + 8'(MacDataW / 8 - 1);
    job_whole  = BeatW'(job.pay_len >> LaneBits);
    job_tail   = TailW'(tail_bytes >> LaneBits);
    job_beats  = job_whole + BeatW'(job_tail);
  end

  always_comb begin
    head_wait = '0;
    if (!active && (kind_q[head] == JOB_FIRE) && tls_q[head] && !tag_got[head] &&
        (prep_age[pid_q[head]] < AgeW'(TagLead))) begin
      head_wait = BeatW'(AgeW'(TagLead) - prep_age[pid_q[head]]);
    end else if (!active && (kind_q[head] == JOB_FIRE) && !tls_q[head] && !pay_lead[head] &&
                 (prep_age[pid_q[head]] < AgeW'(PayLead))) begin
      head_wait = BeatW'(AgeW'(PayLead) - prep_age[pid_q[head]]);
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      logic [BeatW-1:0] done;
      done = ((head == 1'(i)) && active) ? sent_q : '0;
      undecided[i] = occ[i] && !gen_done[i] && (kind_q[i] == JOB_FIRE) && !passed_q[i];
      whole_left[i] = '0;
      short_left[i] = '0;
      if (occ[i] && !gen_done[i]) begin
        whole_left[i] = beats_q[i] - done + ((head == 1'(i)) ? head_wait : '0);
        short_left[i] = ((beats_q[i] < BeatW'(CsumBeats)) ? beats_q[i] : BeatW'(CsumBeats)) -
            done + ((head == 1'(i)) ? head_wait : '0);
      end
    end
    last_slot = undecided[!head] ? !head : head;
    last_undecided = undecided[last_slot];
    whole_sum = (BeatW + 2)'(whole_left[0]) + (BeatW + 2)'(whole_left[1]);
    short_sum = whole_sum;
    if (last_undecided) begin
      short_sum = (BeatW + 2)'(whole_left[!last_slot]) + (BeatW + 2)'(short_left[last_slot]);
    end
    whole_base = whole_sum + (BeatW + 2)'(job_whole);
    short_base = short_sum + (BeatW + 2)'(job_whole);
    whole_taken = whole_base + (BeatW + 2)'(job_tail);
    // A fire's header alone takes the beats up to the checksum beat
    short_taken = job_fire ? whole_sum + (BeatW + 2)'(CsumBeats) :
        short_base + (BeatW + 2)'(job_tail);
  end

  // Both counts of this cycle's job are formed, and the late accept picks one.
  // The counts are kept apart, or synthesis moves the pick ahead of their sums.
  (* keep *)logic [1:0][CountW-1:0] whole_count;
  (* keep *)logic [1:0][CountW-1:0] short_count;

  assign whole_count[0] = port_count(whole_sum);
  assign whole_count[1] = port_count(whole_taken);
  assign short_count[0] = port_count(short_sum);
  assign short_count[1] = port_count(short_taken);

  always_ff @(posedge clk) begin
    if (rst) begin
      job.port_free_in  <= '0;
      job.abort_free_in <= '0;
    end else begin
      job.port_free_in  <= whole_count[accept];
      job.abort_free_in <= short_count[accept];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_q   <= '0;
      passed_q <= '0;
    end else begin
      if (gen) begin
        sent_q <= gen_end ? '0 : sent_q + 1'b1;
      end
      for (int i = 0; i < Slots; i++) begin
        if (slot_load[i]) begin
          passed_q[i] <= 1'b0;
        end else if (gen_pass && (head == 1'(i))) begin
          passed_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (slot_load[i]) begin
        beats_q[i] <= job_beats;
      end
    end
  end

  // Slot bookkeeping
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      slot_free[i] = gen_done[i] && ((kind_q[i] != JOB_FIRE) || info_got[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      occ <= '0;
      gen_done <= '0;
      info_got <= '0;
      staged <= '0;
      skipped <= '0;
      rd_started <= '0;
      head <= 1'b0;
      tail <= 1'b0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (slot_load[i]) begin
          occ[i] <= 1'b1;
          gen_done[i] <= 1'b0;
          info_got[i] <= 1'b0;
          staged[i] <= 1'b0;
          skipped[i] <= 1'b0;
          rd_started[i] <= 1'b0;
        end else begin
          if (slot_free[i]) begin
            occ[i] <= 1'b0;
            gen_done[i] <= 1'b0;
          end else if (head_end && (head == 1'(i))) begin
            gen_done[i] <= 1'b1;
          end
          if (tpl_rd.info_valid && (info_slot == 1'(i))) begin
            info_got[i] <= 1'b1;
          end
          if (stage_done_valid && (stage_done_slot == 1'(i))) begin
            staged[i]  <= 1'b1;
            skipped[i] <= stage_done_skip;
          end
          if (resend.rd_start && (rd_sel == 1'(i))) begin
            rd_started[i] <= 1'b1;
          end
        end
      end
      if (accept != swap) begin
        tail <= !tail;
      end
      if (head_end || swap) begin
        head <= !head;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (slot_capture[i]) begin
        id_q[i] <= job.id;
        kind_q[i] <= job.kind;
        sid_q[i] <= job.sid;
        seq_q[i] <= job_seq;
        pay_len_q[i] <= job.pay_len;
        spec_q[i] <= job.spec;
        rtx_slot_q[i] <= job.rtx_slot;
        tls_q[i] <= job_fire && (job.mode != MODE_TCP);
        pid_q[i] <= job_pid;
        rec_slot_q[i] <= use_alt ? job.alt_rec_seq[0] : job.rec_seq[0];
        ctr_mask_q[i] <= '0;
        tod_q[i] <= '0;
      end else if (tpl_rd.info_valid && (info_slot == 1'(i))) begin
        ctr_mask_q[i] <= tpl_rd.info_ctr_mask;
        tod_q[i] <= tpl_rd.info_tod_bcd;
      end
      if (slot_sum_write[i]) begin
        pay_sum_q[i] <= slot_sum[i];
      end
    end
  end
endmodule
