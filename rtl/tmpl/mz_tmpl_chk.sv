// Template unit checker

module mz_tmpl_chk
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic cmd_ready,
    input logic done_valid,
    input logic done_ready,
    input logic [TagW+8+8+64-1:0] done_data,
    input logic bind_valid,
    input logic row_wr_req,
    input logic row_rd_en,
    input logic row_rd_pick,
    input logic req_valid,
    input logic req_ready,
    input logic info_valid,
    input logic data_valid,
    input logic data_ready,
    input logic data_flush,
    input logic [MacDataW-1:0] data,
    input logic [MacDataW/8-1:0] keep,
    input logic last,
    input logic [$clog2(CommitDepth+1)-1:0] commit_count,
    input logic fire_desc_valid,
    input logic fire_desc_loaded,
    input logic prep_valid,
    input logic prep_ready,
    input logic prep_tls,
    input logic prep_taken,
    input logic req_ready_any,
    input logic [FireSlots-1:0] entry_wait,
    input prep_id_t entry_id[FireSlots],
    input prep_id_t prep_id,
    input logic fix_valid,
    input logic fix_ready,
    input tmpl_desc_t fire_desc
);
  localparam int unsigned Lanes = MacDataW / 8;

  logic [3:0] info_owed;
  logic [3:0] frames_owed;

  mz_hs_chk #(
      .Width(TagW + 8 + 8 + 64),
      .Name ("tmpl done")
  ) u_done_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(done_valid),
      .ready(done_ready),
      .data (done_data)
  );

  mz_hs_chk #(
      .Width(MacDataW + Lanes + 1),
      .Name ("tmpl payload")
  ) u_data_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(data_valid),
      .ready(data_ready || data_flush),
      .data ({data, keep, last})
  );

  // Nothing moves before the descriptors are cleared
  a_quiet_until_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |->
      !cmd_ready && !req_ready && !prep_ready && !done_valid && !info_valid && !data_valid &&
      !bind_valid)
  else $error("mz_tmpl: transfer offered before init_done");

  // The row port takes load writes without looking at the sweep
  a_no_row_write_in_sweep :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !row_wr_req)
  else $error("mz_tmpl: template row write before init_done");

  // The store's address select has registers of its own
  a_row_pick_copy :
  assert property (@(posedge clk) disable iff (rst) row_rd_pick == row_rd_en)
  else $error("mz_tmpl: row address pick differs from the row read enable");

  a_bind_with_done :
  assert property (@(posedge clk) disable iff (rst) bind_valid |-> done_valid && done_ready)
  else $error("mz_tmpl: binding outside a completion");

  // Payload beats carry whole lanes from lane 0
  a_keep_nonzero :
  assert property (@(posedge clk) disable iff (rst) data_valid |-> keep != '0)
  else $error("mz_tmpl: payload beat without bytes");

  a_keep_full_inside :
  assert property (@(posedge clk) disable iff (rst) data_valid && !last |-> &keep)
  else $error("mz_tmpl: partial beat inside a payload");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst) data_valid |-> ((keep & (keep + 1'b1)) == '0))
  else $error("mz_tmpl: keep not contiguous from lane 0");

  // Every accepted request gets one info pulse, then one payload
  always_ff @(posedge clk) begin
    if (rst) begin
      info_owed   <= '0;
      frames_owed <= '0;
    end else begin
      info_owed <= info_owed + 4'(req_valid && req_ready) - 4'(info_valid);
      frames_owed <= frames_owed + 4'(req_valid && req_ready) -
          4'(data_valid && data_ready && last) - 4'(data_flush);
    end
  end

  // Every preparation is reported on the next cycle
  a_prep_taken :
  assert property (@(posedge clk) disable iff (rst) prep_valid && prep_ready |=> prep_taken)
  else $error("mz_tmpl: preparation taken without its report");

  a_prep_report :
  assert property (@(posedge clk) disable iff (rst) prep_taken |-> $past(prep_valid && prep_ready))
  else $error("mz_tmpl: preparation reported but not taken");

  // An ID is not prepared again while a taken payload request still waits
  // for its payload facts
  for (genvar k = 0; k < FireSlots; k++) begin : g_entry
    a_prep_entry_busy :
    assert property (@(posedge clk) disable iff (rst)
        prep_valid && prep_ready |-> !(entry_wait[k] && (entry_id[k] == prep_id)))
    else $error("mz_tmpl: ID prepared again while its payload request waits");
  end

  a_req_ready_stable :
  assert property (@(posedge clk) disable iff (rst) req_ready |-> req_ready_any)
  else $error("mz_tmpl: payload request taken without a free stream slot");

  a_info_owed :
  assert property (@(posedge clk) disable iff (rst) info_valid |-> info_owed != '0)
  else $error("mz_tmpl: info without a request");

  a_frame_owed :
  assert property (@(posedge clk) disable iff (rst) data_valid |-> frames_owed != '0)
  else $error("mz_tmpl: payload without a request");

  // A flush drops a whole payload, none of which was taken
  a_flush_owed :
  assert property (@(posedge clk) disable iff (rst) data_flush |-> frames_owed != '0)
  else $error("mz_tmpl: flush without a request");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (rst) data_flush |-> !(data_valid && data_ready))
  else $error("mz_tmpl: payload taken in the cycle of a flush");

  a_fire_slots :
  assert property (@(posedge clk) disable iff (rst) frames_owed <= 4'(FireSlots))
  else $error("mz_tmpl: more requests accepted than fire slots");

  a_fire_loaded :
  assert property (@(posedge clk) disable iff (rst) fire_desc_valid |-> fire_desc_loaded)
  else $error("mz_tmpl: fire on a template that is not loaded");

  // A TLS preparation opens its correction on the next cycle, and the GHASH
  // unit takes it there, because the blocks follow at a fixed distance
  a_fix_opens :
  assert property (@(posedge clk) disable iff (rst)
      prep_valid && prep_ready && prep_tls |-> ##1 fix_valid)
  else $error("mz_tmpl: TLS preparation without its GHASH correction");

  a_fix_taken :
  assert property (@(posedge clk) disable iff (rst) fix_valid |-> fix_ready)
  else $error("mz_tmpl: GHASH correction offered while the unit is busy");

  a_tls_spacing :
  assert property (@(posedge clk) disable iff (rst)
      prep_valid && prep_ready && prep_tls |=> !prep_ready)
  else $error("mz_tmpl: preparation taken right after a TLS preparation");

  a_commit_room :
  assert property (@(posedge clk) disable iff (rst) commit_count <= ($clog2(
      CommitDepth + 1
  ))'(CommitDepth))
  else $error("mz_tmpl: counter commit queue overflow");

  // Every patch field kind applied to a fired frame
  localparam int unsigned PatchKinds = int'(PATCH_TICK_BIN) + 1;

  logic [PatchKinds-1:0] kind_fired;

  always_comb begin
    kind_fired = '0;
    for (int j = 0; j < MaxPatches; j++) begin
      for (int k = 0; k < PatchKinds; k++) begin
        if (fire_desc_valid && fire_desc.patch_valid[j] && fire_desc.patch[j].kind == patch_kind_e'(k)) begin
          kind_fired[k] = 1'b1;
        end
      end
    end
  end

  logic unused_fire_desc;
  assign unused_fire_desc = ^fire_desc;

  c_patch_bin_ctr :
  cover property (@(posedge clk) disable iff (rst) kind_fired[3'(PATCH_BIN_CTR)]);
  c_patch_ascii_ctr :
  cover property (@(posedge clk) disable iff (rst) kind_fired[3'(PATCH_ASCII_CTR)]);
  c_patch_bcd_time :
  cover property (@(posedge clk) disable iff (rst) kind_fired[3'(PATCH_BCD_TIME)]);
  c_patch_sum8 :
  cover property (@(posedge clk) disable iff (rst) kind_fired[3'(PATCH_SUM8)]);
  c_patch_tick_bin :
  cover property (@(posedge clk) disable iff (rst) kind_fired[3'(PATCH_TICK_BIN)]);
endmodule

bind mz_tmpl mz_tmpl_chk u_mz_tmpl_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .cmd_ready(cmd.ready),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done_data({done.tag, done.opcode, done.status, done.detail}),
    .bind_valid(binding.valid),
    .row_wr_req(row_wr_req),
    .row_rd_en(stream_rd_en),
    .row_rd_pick(stream_rd_pick),
    .req_valid(tpl_rd.req_valid),
    .req_ready(tpl_rd.req_ready),
    .info_valid(tpl_rd.info_valid),
    .data_valid(tpl_rd.data_valid),
    .data_ready(tpl_rd.data_ready),
    .data_flush(tpl_rd.data_flush),
    .data(tpl_rd.data),
    .keep(tpl_rd.keep),
    .last(tpl_rd.last),
    .commit_count(u_ctr.queue_count),
    .fire_desc_valid(u_patch.s2_valid),
    .fire_desc_loaded(u_patch.s2_desc.loaded),
    .prep_valid(prep.valid),
    .prep_ready(prep.ready),
    .prep_tls(prep.tls),
    .prep_taken(tpl_rd.prep_taken),
    .req_ready_any(u_prep.outstanding < 2'(FireSlots)),
    .entry_wait({
      (u_prep.to_info == 2'd2) || ((u_prep.to_info != '0) && (u_prep.info_ptr == 1'b1)),
      (u_prep.to_info == 2'd2) || ((u_prep.to_info != '0) && (u_prep.info_ptr == 1'b0))
    }),
    .entry_id(u_prep.req_id_q),
    .prep_id(prep.id),
    .fix_valid(gh_fix.valid),
    .fix_ready(gh_fix.ready),
    .fire_desc(u_patch.s2_desc)
);
