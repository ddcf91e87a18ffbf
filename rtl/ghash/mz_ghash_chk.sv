// GHASH unit checker

module mz_ghash_chk
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    parameter int unsigned SlotBits = 2 * CfgTemplates
) (
    input logic clk,
    input logic rst,

    input logic fix_valid,
    input logic fix_ready,
    input logic [$bits(job_id_t)+1+$bits(tmpl_t)+RecW+MaxPatchedBlocks*128-1:0] fix_data,
    input logic tag_valid,

    input logic hs_valid,
    input logic hs_ready,
    input logic [$bits(sid_t)+2+256-1:0] hs_data,
    input logic hs_tag_valid,
    input logic hs_running,

    input logic [1:0] fix_req,
    input logic [1:0] fix_gnt,
    input logic [MulLanes-1:0] res_valid,
    input mul_tag_t [MulLanes-1:0] res_tag,
    input logic [BuildContexts-1:0] chain_returned,

    input logic key_push,
    input sid_t key_sid,
    input logic inst_valid,
    input sid_t inst_sid,
    input logic fin_push,
    input logic fin_full,
    input logic slot_we,
    input logic [SlotBits-1:0] slot_valid,
    input logic row_req,
    input logic ks_req
);
  // Channels into the unit hold until taken
  mz_hs_chk #(
      .Width($bits(fix_data)),
      .Name ("mz_ghash fix")
  ) u_fix_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(fix_valid),
      .ready(fix_ready),
      .data (fix_data)
  );

  mz_hs_chk #(
      .Width($bits(hs_data)),
      .Name ("mz_ghash host send")
  ) u_hs_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(hs_valid),
      .ready(hs_ready),
      .data (hs_data)
  );

  // Fire corrections are never refused a lane
  a_fix_granted :
  assert property (@(posedge clk) disable iff (rst) fix_gnt == fix_req)
  else $error("mz_ghash: fire correction refused a lane");

  // Tag and sum follow a taken fire at a fixed latency, and only then
  a_fix_latency :
  assert property (@(posedge clk) disable iff (rst)
      fix_valid && fix_ready |-> ##FixLatency tag_valid)
  else $error("mz_ghash: tag missing %0d cycles after a fire", FixLatency);

  a_tag_expected :
  assert property (@(posedge clk) disable iff (rst) tag_valid |-> $past(
      fix_valid && fix_ready, FixLatency
  ))
  else $error("mz_ghash: tag without a fire");

  // A product on a lane always belongs to a known client
  for (genvar l = 0; l < MulLanes; l++) begin : g_lane
    a_res_client :
    assert property (@(posedge clk) disable iff (rst)
        res_valid[l] |-> res_tag[l].client inside {CLIENT_FIX, CLIENT_HS, CLIENT_PRE})
    else $error("mz_ghash: product of lane %0d for no client", l);
  end

  // The chain takes its products at the latency it counts from the grant
  logic [BuildContexts-1:0] chain_products;

  always_comb begin
    chain_products = '0;
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_PRE
          && res_tag[l].ctx < MulCtxW'(BuildContexts)) begin
        chain_products[res_tag[l].ctx[$clog2(BuildContexts)-1:0]] = 1'b1;
      end
    end
  end

  a_chain_return :
  assert property (@(posedge clk) disable iff (rst) chain_returned == chain_products)
  else $error("mz_ghash: chain product not at its counted latency");

  // No block is taken while a host-send record is being finished
  a_hs_hold :
  assert property (@(posedge clk) disable iff (rst) !hs_running |-> !hs_ready)
  else $error("mz_ghash: host-send block taken while a tag is made");

  a_hs_tag :
  assert property (@(posedge clk) disable iff (rst) hs_tag_valid |-> $past(!hs_ready))
  else $error("mz_ghash: host-send tag while blocks are taken");

  // Track the keys since each session's install. The key store holds one key
  // per session, which is enough only while every install brings one key.
  logic [CfgSessions-1:0] key_since_inst;

  always_ff @(posedge clk) begin
    if (rst) begin
      key_since_inst <= '0;
    end else begin
      if (inst_valid) begin
        key_since_inst[inst_sid[$clog2(CfgSessions)-1:0]] <= 1'b0;
      end
      if (key_push) begin
        key_since_inst[key_sid[$clog2(CfgSessions)-1:0]] <= 1'b1;
      end
    end
  end

  // Queues never overflow
  a_key_room :
  assert property (@(posedge clk) disable iff (rst) key_push |-> !key_since_inst[key_sid[$clog2(
      CfgSessions
  )-1:0]])
  else $error("mz_ghash: second key of one install would overwrite a waiting key");

  a_fin_room :
  assert property (@(posedge clk) disable iff (rst) fin_push |-> !fin_full)
  else $error("mz_ghash: finish queue overflow");

  // A slot turns valid only with its write, which the slot RAM takes from its
  // column registers in the cycle of w2_keep
  a_slot_written :
  assert property (@(posedge clk) disable iff (rst) (slot_valid & ~$past(
      slot_valid
  )) != '0 |-> $past(
      slot_we
  ))
  else $error("mz_ghash: slot valid without a write");

  // Requests and outputs are never unknown
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {fix_ready, tag_valid, hs_ready, hs_tag_valid, row_req, ks_req}
  ))
  else $error("mz_ghash: unknown request or valid");
endmodule

bind mz_ghash mz_ghash_chk u_chk (
    .clk(clk),
    .rst(rst),
    .fix_valid(fix.valid),
    .fix_ready(fix.ready),
    .fix_data({fix.id, fix.alt, fix.tmpl, fix.rec, fix.blocks}),
    .tag_valid(tag.valid),
    .hs_valid(hs.valid),
    .hs_ready(hs.ready),
    .hs_data({hs.sid, hs.first, hs.last, hs.data, hs.mask}),
    .hs_tag_valid(hs.tag_valid),
    .hs_running(u_hs.state == u_hs.HS_RUN),
    .fix_req(u_arb.fix_req),
    .fix_gnt(u_arb.gnt[1:0]),
    .res_valid(res_valid),
    .res_tag(res_tag),
    .chain_returned(u_pre.u_chain.returned),
    .key_push(key.done),
    .key_sid(key.done_sid),
    .inst_valid(install.valid),
    .inst_sid(install.sid),
    .fin_push(u_pre.u_pass.fin_store),
    .fin_full(u_pre.u_pass.u_fin.full),
    .slot_we(u_pre.u_slots.w2_keep),
    .slot_valid(slot_valid),
    .row_req(tmpl.row_req),
    .ks_req(ks_pre.req)
);
