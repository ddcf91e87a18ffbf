// Frame builder checker

module mz_txb_chk
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic job_valid,
    input logic job_ready,
    input job_kind_e job_kind,
    input logic [15:0] job_pay_len,
    input logic mac_tvalid,
    input logic mac_tready,
    input logic [MacDataW-1:0] mac_tdata,
    input logic [MacDataW/8-1:0] mac_tkeep,
    input logic mac_tlast,
    input logic mac_tuser,
    input logic ring_valid,
    input logic ring_ready,
    input logic ring_first,
    input logic [15:0] ring_len,
    input logic [MacDataW-1:0] ring_data,
    input logic [MacDataW/8-1:0] ring_keep,
    input logic ring_last,
    input logic tpl_req_valid,
    input logic tpl_req_ready,
    input tmpl_t tpl_req_tmpl,
    input sid_t tpl_req_sid,
    input logic hbuf_req,
    input logic [HbufAddrW-5:0] hbuf_addr,
    input logic pass_valid,
    input logic done_valid,
    input logic done_silent,
    input logic [CfgSessions-1:0] job_stop,
    input logic gen_first,
    input job_kind_e frame_kind,
    input sid_t frame_sid,
    input logic gen_late_verdict,
    input logic gen_late_info,
    input logic copy_push,
    input logic copy_full,
    input logic ks_valid,
    input logic ks_ready,
    input logic [SidW+RecW+32+mz_aes_pkg::JobBlocksW-1:0] ks_request,
    input logic hs_valid,
    input logic hs_ready,
    input logic [SidW+2+256-1:0] hs_block,
    input logic hs_tag_valid,
    input sid_t hs_tag_sid,
    input logic seal_start,
    input logic seal_idle,
    input logic seal_queue_empty,
    input logic seal_tag_wait,
    input sid_t seal_sid,
    input logic ks_req,
    input sid_t ks_sid,
    input logic ks_slot,
    input mz_aes_pkg::ks_block_t ks_block,
    input logic ks_fill,
    input sid_t ks_fill_sid,
    input logic ks_fill_slot,
    input mz_aes_pkg::ks_block_t ks_fill_block,
    input rec_t ks_fill_rec,
    input mz_aes_pkg::block_t ks_fill_data,
    input logic tls_produce,
    input logic [6:0] tls_beat,
    input logic [9:0] tls_len,
    input logic [MacDataW-1:0] tls_pt,
    input logic [MacDataW-1:0] tls_next,
    input logic fire_reading,
    input logic [1:0] job_load,
    input logic job_use_alt,
    input rec_t job_rec,
    input rec_t job_alt_rec,
    input logic head,
    input logic job_alt_valid,
    input logic [1:0] slot_occ,
    input logic [1:0] slot_done,
    input job_kind_e slot_kind[2],
    input sid_t slot_sid[2],
    input logic tail,
    input logic head_end,
    input logic frame_active,
    input logic [4:0] port_free_in,
    input logic [4:0] abort_free_in,
    input logic job_desc_wait,
    input logic go_valid,
    input job_id_t go_id,
    input logic go_ok,
    input job_id_t frame_id
);
  localparam int unsigned MaxStaged = 2048;

  // A test that withholds a verdict on purpose sets this plusarg
  logic late_verdict_ok;

  initial begin
    late_verdict_ok = $test$plusargs("txb_late_verdict_ok");
  end

  // Handshakes driven by the frame builder
  mz_hs_chk #(
      .Width(MacDataW + MacDataW / 8 + 2),
      .Name ("mz_txb mac_tx")
  ) u_mac_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(mac_tvalid),
      .ready(mac_tready),
      .data ({mac_tdata, mac_tkeep, mac_tlast, mac_tuser})
  );

  mz_hs_chk #(
      .Width(1 + 16 + MacDataW + MacDataW / 8 + 1),
      .Name ("mz_txb ring_wr")
  ) u_ring_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(ring_valid),
      .ready(ring_ready),
      .data ({ring_first, ring_len, ring_data, ring_keep, ring_last})
  );

  mz_hs_chk #(
      .Width(TmplW + SidW),
      .Name ("mz_txb tpl_rd request")
  ) u_tpl_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(tpl_req_valid),
      .ready(tpl_req_ready),
      .data ({tpl_req_tmpl, tpl_req_sid})
  );

  mz_hs_chk #(
      .Width($bits(ks_request)),
      .Name ("mz_txb ks_job")
  ) u_ks_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(ks_valid),
      .ready(ks_ready),
      .data (ks_request)
  );

  mz_hs_chk #(
      .Width($bits(hs_block)),
      .Name ("mz_txb hs_tag")
  ) u_hs_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(hs_valid),
      .ready(hs_ready),
      .data (hs_block)
  );

  // TLS segments are sealed one at a time, and a tag comes only when awaited
  a_seal_start_queued :
  assert property (@(posedge clk) disable iff (rst) seal_start |-> !seal_queue_empty)
  else $error("mz_txb: TLS segment started with no sealing request queued");

  a_seal_start_idle :
  assert property (@(posedge clk) disable iff (rst) seal_start |-> seal_idle)
  else $error("mz_txb: TLS segment started while the last one is being sealed");

  a_seal_tag_awaited :
  assert property (@(posedge clk) disable iff (rst)
    hs_tag_valid |-> seal_tag_wait && hs_tag_sid == seal_sid)
  else $error("mz_txb: GHASH tag of session %0d not awaited", hs_tag_sid);

  // Frames on the wire
  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (rst)
    mac_tvalid && mac_tready && !mac_tlast |=> mac_tvalid)
  else $error("mz_txb: tvalid dropped inside a frame");

  a_abort_on_last :
  assert property (@(posedge clk) disable iff (rst) mac_tvalid && mac_tuser |-> mac_tlast)
  else $error("mz_txb: abort flag before the last beat");

  a_keep_dense :
  assert property (@(posedge clk) disable iff (rst) mac_tvalid && !mac_tlast |-> mac_tkeep == '1)
  else $error("mz_txb: partial tkeep before the last beat");

  a_pass_whole :
  assert property (@(posedge clk) disable iff (rst)
    pass_valid |-> mac_tvalid && mac_tready && !mac_tuser)
  else $error("mz_txb: checksum beat passed on an aborted beat");

  a_done_at_last :
  assert property (@(posedge clk) disable iff (rst)
    done_valid && !done_silent |-> mac_tvalid && mac_tready && mac_tlast)
  else $error("mz_txb: frame result away from the last beat");

  // Port counts
  a_abort_count_first :
  assert property (@(posedge clk) disable iff (rst) abort_free_in <= port_free_in)
  else $error("mz_txb: the port frees later after an abort than after a whole frame");

  a_port_count_idle :
  assert property (@(posedge clk) disable iff (rst)
    slot_occ == '0 && !(job_valid && job_ready) |=> port_free_in == '0)
  else $error("mz_txb: port count not 0 with no frame taken");

  // A session that stops at once starts no frame from the next cycle on
  logic [2**SidW-1:0] stop_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      stop_seen <= '0;
    end else begin
      stop_seen <= (2 ** SidW)'(job_stop);
    end
  end

  a_no_start_when_stopped :
  assert property (@(posedge clk) disable iff (rst)
    gen_first && frame_kind != JOB_RAW |-> !stop_seen[frame_sid])
  else $error("mz_txb: frame of stopped session %0d started", frame_sid);

  // Nothing moves until initialization ends
  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (rst)
    !init_done |-> !mac_tvalid && !job_ready && !ring_valid && !tpl_req_valid && !hbuf_req)
  else $error("mz_txb: transfer before init_done");

  // Verdict and template info due before the checksum beat
  a_verdict_in_time :
  assert property (@(posedge clk) disable iff (rst || late_verdict_ok) !gen_late_verdict)
  else $error("mz_txb: no verdict by the checksum beat");

  a_info_in_time :
  assert property (@(posedge clk) disable iff (rst) !gen_late_info)
  else $error("mz_txb: template info or data late at the checksum beat");

  // Staged payloads fit one half of the double buffer
  a_staged_len :
  assert property (@(posedge clk) disable iff (rst)
    job_valid && job_ready && (job_kind == JOB_HOST_SEG || job_kind == JOB_RAW) |->
      job_pay_len != '0 && job_pay_len <= 16'(MaxStaged))
  else $error("mz_txb: staged payload length %0d out of range", job_pay_len);

  // Ring copy never overflows its queue
  a_copy_room :
  assert property (@(posedge clk) disable iff (rst) copy_push |-> !copy_full)
  else $error("mz_txb: ring copy queue overflow");

  a_ring_len :
  assert property (@(posedge clk) disable iff (rst) ring_valid && ring_first |-> ring_len != '0)
  else $error("mz_txb: ring copy of an empty payload");

  a_hbuf_addr_held :
  assert property (@(posedge clk) disable iff (rst) hbuf_req |-> !$isunknown(hbuf_addr))
  else $error("mz_txb: host buffer address unknown");

  // Record held by every keystream block, from the buffer's write reports
  localparam int unsigned KsBlocks = KsBlocksPerRecord;
  rec_t ks_held_rec[CfgSessions][2][KsBlocks];
  mz_aes_pkg::block_t ks_held_data[CfgSessions][2][KsBlocks];
  logic ks_held[CfgSessions][2][KsBlocks];
  rec_t fire_rec[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < CfgSessions; s++) begin
        for (int k = 0; k < 2; k++) begin
          for (int b = 0; b < KsBlocks; b++) begin
            ks_held[s][k][b] <= 1'b0;
          end
        end
      end
    end else if (ks_fill && 32'(ks_fill_block) < KsBlocks) begin
      ks_held[ks_fill_sid][ks_fill_slot][ks_fill_block] <= 1'b1;
      ks_held_rec[ks_fill_sid][ks_fill_slot][ks_fill_block] <= ks_fill_rec;
      ks_held_data[ks_fill_sid][ks_fill_slot][ks_fill_block] <= ks_fill_data;
    end
  end

  // Record of each job slot, in the variant that the slot took
  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (job_load[i]) begin
        fire_rec[i] <= job_use_alt ? job_alt_rec : job_rec;
      end
    end
  end

  // A fire reads the keystream of its own record, in the slot of that record
  a_ks_own_record :
  assert property (@(posedge clk) disable iff (rst) fire_reading && ks_req |->
      ks_slot == fire_rec[head][0] && ks_held[ks_sid][ks_slot][ks_block] &&
      ks_held_rec[ks_sid][ks_slot][ks_block] == fire_rec[head])
  else
    $error(
        "mz_txb: fire of record %0d reads keystream of record %0d",
        fire_rec[head],
        ks_held_rec[ks_sid][ks_slot][ks_block]
    );

  // and no block of that slot is rewritten while the fire is on
  a_ks_not_rewritten :
  assert property (@(posedge clk) disable iff (rst) fire_reading && ks_fill |->
      !(ks_fill_sid == ks_sid && ks_fill_slot == fire_rec[head][0]))
  else $error("mz_txb: keystream of a fire rewritten while it is read");

  // Every record byte is the plaintext or content type under the byte of
  // the keystream block that the buffer wrote for the fire's record
  logic tls_cipher_ok;

  always_comb begin
    tls_cipher_ok = 1'b1;
    for (int l = 0; l < MacDataW / 8; l++) begin
      logic [9:0] pos;
      logic [4:0] block;
      logic [7:0] plain;
      pos   = {tls_beat, 3'b000} + 10'(l);
      block = 5'(pos[9:4]) + 5'd1;
      plain = (pos < tls_len) ? tls_pt[8*l+:8] : 8'h17;
      if (pos <= tls_len && 32'(block) < KsBlocks) begin
        if (!ks_held[ks_sid][ks_slot][block] ||
            ks_held_rec[ks_sid][ks_slot][block] != fire_rec[head] ||
            tls_next[8*l+:8] != (plain ^ ks_held_data[ks_sid][ks_slot][block][8*pos[3:0]+:8])) begin
          tls_cipher_ok = 1'b0;
        end
      end
    end
  end

  a_cipher_own_block :
  assert property (@(posedge clk) disable iff (rst) fire_reading && tls_produce |-> tls_cipher_ok)
  else $error("mz_txb: record byte not encrypted with the keystream of record %0d", fire_rec[head]);

  // Kind of every frame between the beat generator and the port
  localparam int unsigned PortFrames = 4;
  job_kind_e port_kind[PortFrames];
  logic [1:0] port_wr;
  logic [1:0] port_rd;
  logic [15:0] port_beat;
  logic port_take;

  assign port_take = mac_tvalid && mac_tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      port_wr   <= '0;
      port_rd   <= '0;
      port_beat <= '0;
    end else begin
      if (gen_first) begin
        port_kind[port_wr] <= frame_kind;
        port_wr <= port_wr + 1'b1;
      end
      if (port_take) begin
        port_beat <= mac_tlast ? '0 : port_beat + 1'b1;
        if (mac_tlast) begin
          port_rd <= port_rd + 1'b1;
        end
      end
    end
  end

  // An aborted fire ends by its checksum beat, before any ciphertext, so
  // that its record number can be used again
  a_fire_abort_before_cipher :
  assert property (@(posedge clk) disable iff (rst)
      port_take && mac_tuser && port_kind[port_rd] == JOB_FIRE |-> port_beat <= 16'd6)
  else $error("mz_txb: fire aborted at beat %0d, after its checksum beat", port_beat);

  // Job queue of the two slots. A slot holds a live job from its load to the
  // end of its frame or its drop. The head names the oldest live job and the
  // tail the slot that takes the next one.
  logic [1:0] slot_live;
  logic [1:0] slot_newer;
  logic newer_ahead;

  assign slot_live = slot_occ & ~slot_done;

  // Record which live job was taken later
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_newer <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (job_load[i]) begin
          slot_newer[i]   <= slot_live[1-i];
          slot_newer[1-i] <= 1'b0;
        end
      end
    end
  end

  assign newer_ahead = slot_live == 2'b11 && slot_newer[head];

  a_queue_empty :
  assert property (@(posedge clk) disable iff (rst) slot_live == '0 |-> head == tail)
  else $error("mz_txb: empty job queue with head slot %0d and tail slot %0d", head, tail);

  a_queue_one :
  assert property (@(posedge clk) disable iff (rst) $onehot(
      slot_live
  ) |-> slot_live[head] && head != tail)
  else
    $error("mz_txb: single job in slot %0d with head %0d and tail %0d", slot_live[1], head, tail);

  a_queue_full :
  assert property (@(posedge clk) disable iff (rst) slot_live == 2'b11 |-> head == tail)
  else $error("mz_txb: two jobs queued with head slot %0d and tail slot %0d", head, tail);

  // Jobs leave in the order taken, except a fire that went ahead of a host
  // segment or raw frame of another session that had not started
  a_queue_order :
  assert property (@(posedge clk) disable iff (rst) newer_ahead |->
      slot_kind[head] == JOB_FIRE &&
      (slot_kind[!head] == JOB_HOST_SEG || slot_kind[!head] == JOB_RAW) &&
      (slot_kind[!head] == JOB_RAW || slot_sid[!head] != slot_sid[head]))
  else
    $error(
        "mz_txb: job of kind %0d left ahead of an older one of kind %0d",
        slot_kind[head],
        slot_kind[!head]
    );

  a_head_held_while_sent :
  assert property (@(posedge clk) disable iff (rst) frame_active && !head_end |=> $stable(head))
  else $error("mz_txb: head slot changed while its frame was on the wire");

  // Mark the IDs with a passing verdict, from the verdict to the end of the frame,
  // and the slots whose fire waits for its DESC verdict
  localparam int unsigned JobIds = 2 ** JobIdW;

  logic [JobIds-1:0] go_passed;
  logic [1:0] desc_waits;

  always_ff @(posedge clk) begin
    if (rst) begin
      go_passed  <= '0;
      desc_waits <= '0;
    end else begin
      for (int v = 0; v < JobIds; v++) begin
        if (go_valid && go_id == JobIdW'(v)) begin
          go_passed[v] <= go_ok;
        end else if (head_end && frame_id == JobIdW'(v)) begin
          go_passed[v] <= 1'b0;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (job_load[i]) begin
          desc_waits[i] <= job_kind == JOB_FIRE && job_desc_wait;
        end
      end
    end
  end

  // A spec = none fire that waits for its DESC verdict starts only after a pass
  a_desc_sure :
  assert property (@(posedge clk) disable iff (rst) gen_first && desc_waits[head] |->
      frame_kind == JOB_FIRE && go_passed[frame_id])
  else $error("mz_txb: fire %0d started before its DESC verdict passed", frame_id);

  // Both outcomes of a fire prepared in two variants
  logic variant_take;

  assign variant_take = job_valid && job_ready && job_kind == JOB_FIRE && job_alt_valid;

  c_variant_lead_commits :
  cover property (@(posedge clk) disable iff (rst) variant_take && !job_use_alt);
  c_variant_lead_aborts :
  cover property (@(posedge clk) disable iff (rst) variant_take && job_use_alt);
endmodule

bind mz_txb mz_txb_chk u_mz_txb_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_kind(job.kind),
    .job_pay_len(job.pay_len),
    .mac_tvalid(mac_tx.tvalid),
    .mac_tready(mac_tx.tready),
    .mac_tdata(mac_tx.tdata),
    .mac_tkeep(mac_tx.tkeep),
    .mac_tlast(mac_tx.tlast),
    .mac_tuser(mac_tx.tuser[0]),
    .ring_valid(ring_wr.valid),
    .ring_ready(ring_wr.ready),
    .ring_first(ring_wr.first),
    .ring_len(ring_wr.len),
    .ring_data(ring_wr.data),
    .ring_keep(ring_wr.keep),
    .ring_last(ring_wr.last),
    .tpl_req_valid(tpl_rd.req_valid),
    .tpl_req_ready(tpl_rd.req_ready),
    .tpl_req_tmpl(tpl_rd.req_tmpl),
    .tpl_req_sid(tpl_rd.req_sid),
    .hbuf_req(hbuf.req),
    .hbuf_addr(hbuf.addr),
    .pass_valid(frame_done.pass_valid),
    .done_valid(frame_done.valid),
    .done_silent(u_done.silent),
    .job_stop(job.stop),
    .gen_first(gen_first),
    .frame_kind(frame_kind),
    .frame_sid(frame_sid),
    .gen_late_verdict(gen_late_verdict),
    .gen_late_info(gen_late_info),
    .copy_push(copy_push),
    .copy_full(copy_block),
    .ks_valid(ks_job.valid),
    .ks_ready(ks_job.ready),
    .ks_request({ks_job.sid, ks_job.rec, ks_job.ctr, ks_job.blocks}),
    .hs_valid(hs_tag.valid),
    .hs_ready(hs_tag.ready),
    .hs_block({hs_tag.sid, hs_tag.first, hs_tag.last, hs_tag.data, hs_tag.mask}),
    .hs_tag_valid(hs_tag.tag_valid),
    .hs_tag_sid(hs_tag.tag_sid),
    .seal_start(seal_start),
    .seal_idle(seal_idle),
    .seal_queue_empty(u_seal.req_empty),
    .seal_tag_wait(u_seal.tag_wait),
    .seal_sid(u_seal.sid),
    .ks_req(ks_fire.req),
    .ks_sid(ks_fire.sid),
    .ks_slot(ks_fire.slot),
    .ks_block(ks_fire.block),
    .ks_fill(ks_fire.fill),
    .ks_fill_sid(ks_fire.fill_sid),
    .ks_fill_slot(ks_fire.fill_slot),
    .ks_fill_block(ks_fire.fill_block),
    .ks_fill_rec(ks_fire.fill_rec),
    .ks_fill_data(ks_fire.fill_data),
    .tls_produce(u_tls.produce),
    .tls_beat(u_tls.r_beat),
    .tls_len(u_tls.len),
    .tls_pt(u_tls.pt_data),
    .tls_next(u_tls.r_next),
    .fire_reading(tls_active),
    .job_load(slot_load),
    .job_use_alt(u_ctl.use_alt),
    .job_rec(job.rec_seq),
    .job_alt_rec(job.alt_rec_seq),
    .head(head),
    .job_alt_valid(job.alt_valid),
    .slot_occ(u_ctl.occ),
    .slot_done(u_ctl.gen_done),
    .slot_kind(u_ctl.kind_q),
    .slot_sid(u_ctl.sid_q),
    .tail(u_ctl.tail),
    .head_end(frame_end),
    .frame_active(active),
    .port_free_in(job.port_free_in),
    .abort_free_in(job.abort_free_in),
    .job_desc_wait(job.desc_wait),
    .go_valid(job.go_valid),
    .go_id(job.go_id),
    .go_ok(job.go_ok),
    .frame_id(frame_id)
);
