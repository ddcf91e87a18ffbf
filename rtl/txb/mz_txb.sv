// Frame builder

module mz_txb
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,
    input ptp_t ptp_time,
    mz_job_if.dst job,
    mz_frame_done_if.src frame_done,
    mz_tpl_rd_if.dst tpl_rd,
    mz_hbuf_rd_if.reader hbuf,
    mz_ring_wr_if.src ring_wr,
    mz_resend_if.reader resend,
    mz_axis_if.src mac_tx,
    mz_ks_rd_if.reader ks_fire,
    mz_ks_job_if.src ks_job,
    mz_rec_if.txb rec,
    mz_tag_if.dst tag,
    mz_hs_tag_if.src hs_tag
);
  localparam int unsigned HdrBytes = 72;
  localparam int unsigned LenW = 12;
  localparam int unsigned Slots = 2;
  localparam int unsigned RoomW = 17;

  // No tables to sweep, so ready one cycle after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Header slots
  logic [Slots-1:0] slot_load;
  logic [Slots-1:0] slot_capture;
  logic [Slots-1:0] slot_sum_load;
  logic [Slots-1:0] slot_sum_write;
  logic [Slots-1:0][15:0] slot_sum;
  logic [Slots-1:0] slot_late_load;
  logic [Slots-1:0][15:0] slot_late_sum;
  logic [Slots-1:0][HdrBytes*8-1:0] slot_hdr_bytes;
  logic [Slots-1:0][6:0] slot_hdr_len;
  logic [Slots-1:0] slot_ip_ready;
  logic [Slots-1:0] slot_tcp_ready;
  logic head;
  seq_t job_seq;
  logic [15:0] job_ip_id;

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    mz_txb_hdr #(
        .HdrBytes(HdrBytes)
    ) u_hdr (
        .clk(clk),
        .rst(rst),
        .load(slot_load[i]),
        .capture(slot_capture[i]),
        .dst_mac(job.dst_mac),
        .src_mac(job.src_mac),
        .vlan_en(job.vlan_en),
        .vlan_tci(job.vlan_tci),
        .src_ip(job.src_ip),
        .dst_ip(job.dst_ip),
        .ip_ttl(job.ip_ttl),
        .ip_tos(job.ip_tos),
        .ip_id(job_ip_id),
        .src_port(job.src_port),
        .dst_port(job.dst_port),
        .seq(job_seq),
        .ack(job.ack),
        .tcp_flags(job.tcp_flags),
        .wnd(job.wnd),
        .ts_en(job.ts_en),
        .tsval(job.tsval),
        .tsecr(job.tsecr),
        .pay_len(job.pay_len),
        .pay_sum_load(slot_sum_load[i]),
        .pay_sum_write(slot_sum_write[i]),
        .pay_sum(slot_sum[i]),
        .late_sum_load(slot_late_load[i]),
        .late_sum(slot_late_sum[i]),
        .hdr_bytes(slot_hdr_bytes[i]),
        .hdr_len(slot_hdr_len[i]),
        .ip_ready(slot_ip_ready[i]),
        .tcp_ready(slot_tcp_ready[i])
    );
  end

  // Staging
  logic stage_req_valid;
  logic stage_req_ready;
  logic stage_req_slot;
  logic stage_req_tls;
  logic [HbufAddrW-1:0] stage_req_offset;
  logic [LenW-1:0] stage_req_len;
  logic stage_done_valid;
  logic stage_done_slot;
  logic [15:0] stage_done_sum;
  logic stage_pay_valid;
  logic [MacDataW-1:0] stage_pay_data;
  logic stage_pay_pop;
  logic stage_ready;
  logic seal_req_ready;
  logic seal_start;
  logic seal_skip;
  logic stage_drop_req;
  logic stage_drop_gone;
  logic drop;
  logic drop_stale;
  logic seal_idle;
  logic stage_done_skip;
  logic [1:0] slot_stop;
  logic seal_pt_req;
  logic [HbufAddrW-5:0] seal_pt_addr;
  logic seal_pt_gnt;
  logic seal_pt_rvalid;
  logic seal_word_valid;
  logic [AxiDataW-1:0] seal_word_data;

  assign stage_req_ready = stage_ready && seal_req_ready;

  mz_txb_stage #(
      .LenW(LenW)
  ) u_stage (
      .clk(clk),
      .rst(rst),
      .req_valid(stage_req_valid),
      .req_ready(stage_ready),
      .req_slot(stage_req_slot),
      .req_tls(stage_req_tls),
      .req_offset(stage_req_offset),
      .req_len(stage_req_len),
      .stop(slot_stop),
      .hbuf(hbuf),
      .seal_start(seal_start),
      .seal_skip(seal_skip),
      .seal_idle(seal_idle),
      .seal_pt_req(seal_pt_req),
      .seal_pt_addr(seal_pt_addr),
      .seal_pt_gnt(seal_pt_gnt),
      .seal_pt_rvalid(seal_pt_rvalid),
      .seal_word_valid(seal_word_valid),
      .seal_word_data(seal_word_data),
      .done_valid(stage_done_valid),
      .done_slot(stage_done_slot),
      .done_skip(stage_done_skip),
      .done_sum(stage_done_sum),
      .pay_valid(stage_pay_valid),
      .pay_data(stage_pay_data),
      .pay_pop(stage_pay_pop),
      .drop_req(stage_drop_req),
      .drop_taken(drop),
      .drop_gone(stage_drop_gone)
  );

  // TLS host segments: keystream, GHASH and the record words
  mz_txb_seal #(
      .LenW(LenW)
  ) u_seal (
      .clk(clk),
      .rst(rst),
      .req_valid(stage_req_valid && stage_req_tls),
      .req_ready(seal_req_ready),
      .req_sid(job.sid),
      .req_rec(job.rec_seq),
      .req_offset(job.hbuf_offset),
      .req_rec_off(job.rec_off),
      .req_rec_len(job.rec_len),
      .req_len(stage_req_len),
      .start(seal_start),
      .skip(seal_skip),
      .idle(seal_idle),
      .pt_req(seal_pt_req),
      .pt_addr(seal_pt_addr),
      .pt_gnt(seal_pt_gnt),
      .pt_rvalid(seal_pt_rvalid),
      .pt_rdata(hbuf.rdata),
      .ks_job(ks_job),
      .hs_tag(hs_tag),
      .word_valid(seal_word_valid),
      .word_data(seal_word_data)
  );

  // Sequencing
  logic startable;
  job_id_t frame_id;
  logic [LenW-1:0] frame_pay_len;
  logic frame_raw;
  logic frame_fire;
  logic frame_spec_wait;
  logic frame_resend;
  logic frame_copy;
  job_kind_e frame_kind;
  sid_t frame_sid;
  seq_t frame_seq;
  logic [15:0] frame_pay_sum;
  ctr_mask_t frame_ctr_mask;
  logic [47:0] frame_tod;
  logic copy_push;
  logic [RoomW-1:0] copy_inflight;
  logic [15:0] ring_room_bulk;
  logic ring_room_fire;
  logic verdict_valid;
  logic verdict_ok;
  logic kill;
  logic hold_abort;
  logic copy_block;
  logic pay_valid;
  logic [MacDataW-1:0] pay_data;
  logic pay_pop;
  logic pay_pop_ahead;
  logic [MacDataW/8-1:0] pay_keep;
  logic [3:0] pay_bytes;
  logic pay_first;
  logic pay_last;
  logic gen_end;
  logic gen_abort;
  logic gen_pass;
  logic drop_room;
  logic frame_end;
  logic gen;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  logic active;
  logic gen_first;
  logic gen_late_verdict;
  logic gen_late_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_first;
  logic out_pass;
  job_id_t out_id;
  logic mac_accept;

  // TLS fire payload
  logic tls_active;
  sid_t tls_sid;
  logic tls_rec_slot;
  logic [TmplLenW-1:0] tls_body_len;
  logic tls_tag_valid;
  logic [127:0] tls_tag;
  logic tls_pt_ready;
  logic tls_pay_valid;
  logic [MacDataW-1:0] tls_pay_data;

  assign mac_accept = mac_tx.tvalid && mac_tx.tready;

  mz_txb_ctl #(
      .LenW (LenW),
      .RoomW(RoomW)
  ) u_ctl (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .job(job),
      .tpl_rd(tpl_rd),
      .resend(resend),
      .cfg(cfg),
      .tag(tag),
      .rec(rec),
      .tls_active(tls_active),
      .tls_sid(tls_sid),
      .tls_rec_slot(tls_rec_slot),
      .tls_body_len(tls_body_len),
      .tls_tag_valid(tls_tag_valid),
      .tls_tag(tls_tag),
      .tls_pt_ready(tls_pt_ready),
      .tls_pay_valid(tls_pay_valid),
      .tls_pay_data(tls_pay_data),
      .slot_load(slot_load),
      .slot_capture(slot_capture),
      .slot_sum_load(slot_sum_load),
      .slot_sum_write(slot_sum_write),
      .slot_sum(slot_sum),
      .slot_late_load(slot_late_load),
      .slot_late_sum(slot_late_sum),
      .head(head),
      .job_seq(job_seq),
      .job_ip_id(job_ip_id),
      .stage_req_valid(stage_req_valid),
      .stage_req_ready(stage_req_ready),
      .stage_req_slot(stage_req_slot),
      .stage_req_tls(stage_req_tls),
      .stage_req_offset(stage_req_offset),
      .stage_req_len(stage_req_len),
      .stage_done_valid(stage_done_valid),
      .stage_done_slot(stage_done_slot),
      .stage_done_skip(stage_done_skip),
      .stage_done_sum(stage_done_sum),
      .slot_stop(slot_stop),
      .stage_pay_valid(stage_pay_valid),
      .stage_drop_req(stage_drop_req),
      .stage_drop_gone(stage_drop_gone),
      .stage_pay_data(stage_pay_data),
      .stage_pay_pop(stage_pay_pop),
      .startable(startable),
      .frame_id(frame_id),
      .frame_pay_len(frame_pay_len),
      .frame_raw(frame_raw),
      .frame_fire(frame_fire),
      .frame_spec_wait(frame_spec_wait),
      .frame_resend(frame_resend),
      .frame_copy(frame_copy),
      .frame_kind(frame_kind),
      .frame_sid(frame_sid),
      .frame_seq(frame_seq),
      .frame_pay_sum(frame_pay_sum),
      .frame_ctr_mask(frame_ctr_mask),
      .frame_tod(frame_tod),
      .verdict_valid(verdict_valid),
      .verdict_ok(verdict_ok),
      .kill(kill),
      .hold_abort(hold_abort),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_pop(pay_pop),
      .active(active),
      .gen(gen),
      .gen_end(gen_end),
      .gen_abort(gen_abort),
      .gen_pass(gen_pass),
      .drop(drop),
      .drop_stale(drop_stale),
      .drop_room(drop_room),
      .ring_room_bulk(ring_room_bulk),
      .ring_room_fire(ring_room_fire),
      .copy_inflight(copy_inflight),
      .copy_beat(pay_bytes),
      .copy_ahead(pay_pop_ahead && frame_copy)
  );

  // Ring copy of the payload as it is sent
  assign copy_push = pay_pop && frame_copy;

  mz_txb_copy #(
      .RoomW(RoomW)
  ) u_copy (
      .clk(clk),
      .rst(rst),
      .push(copy_push),
      .first(pay_first),
      .last(pay_last),
      .keep(pay_keep),
      .beat_bytes(pay_bytes),
      .data(pay_data),
      .sid(frame_sid),
      .seq(frame_seq),
      .len(16'(frame_pay_len)),
      .full(copy_block),
      .inflight(copy_inflight),
      .room_bulk(ring_room_bulk),
      .room_fire(ring_room_fire),
      .ring_wr(ring_wr)
  );

  // Frame results at the last beat on the wire
  mz_txb_done u_done (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .gen_end(gen_end),
      .gen_abort(gen_abort),
      .drop(drop),
      .drop_stale(drop_stale),
      .drop_room(drop_room),
      .frame_id(frame_id),
      .frame_kind(frame_kind),
      .frame_sid(frame_sid),
      .frame_seq(frame_seq),
      .frame_pay_len(16'(frame_pay_len)),
      .frame_pay_sum(frame_pay_sum),
      .frame_ctr_mask(frame_ctr_mask),
      .frame_tod(frame_tod),
      .mac_accept(mac_accept),
      .mac_last(mac_tx.tlast),
      .out_first(out_first),
      .out_pass(out_pass),
      .out_id(out_id),
      .frame_done(frame_done),
      .stat(stat)
  );

  assign frame_end = gen_end || drop;

  mz_txb_tls u_tls (
      .clk(clk),
      .rst(rst),
      .active(tls_active),
      .sid(tls_sid),
      .rec_slot(tls_rec_slot),
      .body_len(tls_body_len),
      .tag_valid(tls_tag_valid),
      .gcm_tag(tls_tag),
      .frame_end(frame_end),
      .pt_valid(tpl_rd.data_valid),
      .pt_data(tpl_rd.data),
      .pt_ready(tls_pt_ready),
      .ks_fire(ks_fire),
      .pay_valid(tls_pay_valid),
      .pay_data(tls_pay_data),
      .pay_pop(pay_pop)
  );

  // Beats of the head frame
  mz_txb_beat #(
      .HdrBytes(HdrBytes),
      .LenW(LenW)
  ) u_beat (
      .clk(clk),
      .rst(rst),
      .startable(startable),
      .frame_id(frame_id),
      .hdr_bytes(slot_hdr_bytes[head]),
      .hdr_len(frame_raw ? 7'd0 : slot_hdr_len[head]),
      .pay_len(frame_pay_len),
      .has_tcp(!frame_raw),
      .fire(frame_fire),
      .spec_wait(frame_spec_wait),
      .resend(frame_resend),
      .copy_en(frame_copy),
      .ip_ready(slot_ip_ready[head]),
      .tcp_ready(slot_tcp_ready[head]),
      .verdict_valid(verdict_valid),
      .verdict_ok(verdict_ok),
      .kill(kill),
      .hold_abort(hold_abort),
      .copy_block(copy_block),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_pop(pay_pop),
      .pay_pop_ahead(pay_pop_ahead),
      .pay_keep(pay_keep),
      .pay_bytes(pay_bytes),
      .pay_first(pay_first),
      .pay_last(pay_last),
      .active(active),
      .gen(gen),
      .gen_first(gen_first),
      .gen_end(gen_end),
      .gen_abort(gen_abort),
      .gen_pass(gen_pass),
      .gen_late_verdict(gen_late_verdict),
      .gen_late_info(gen_late_info),
      .out_first(out_first),
      .out_pass(out_pass),
      .out_id(out_id),
      .mac_tx(mac_tx)
  );
endmodule
