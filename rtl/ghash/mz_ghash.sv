// GHASH unit

module mz_ghash
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned SlotAddrW = TmplIdxW + 1
) (
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,

    mz_install_if.dst install,
    mz_aes_key_if.mon key,
    mz_ks_rd_if.reader ks_pre,
    input logic [CfgTemplates-1:0] tmpl_busy,
    mz_gh_tmpl_if.ghash tmpl,
    mz_gh_fix_if.dst fix,
    mz_tag_if.src tag,
    mz_gh_rdy_if.ghash rdy,
    mz_hs_tag_if.dst hs
);
  logic [1:0] fix_req;
  gblock_t [1:0] fix_a;
  gblock_t [1:0] fix_b;
  logic hs_req;
  logic hs_gnt;
  gblock_t hs_a;
  gblock_t hs_b;
  logic [1:0] pre_req;
  logic [1:0] pre_gnt;
  gblock_t [1:0] pre_a;
  gblock_t [1:0] pre_b;
  logic [1:0][MulCtxW-1:0] pre_ctx;
  logic [MulLanes-1:0] res_valid;
  gblock_t [MulLanes-1:0] res_p;
  mul_tag_t [MulLanes-1:0] res_tag;

  logic slot_we;
  logic [SlotAddrW-1:0] slot_waddr;
  slot_t slot_wdata;
  logic slot_re;
  logic [SlotAddrW-1:0] slot_raddr;
  slot_t slot_rdata;
  logic [2*CfgTemplates-1:0] slot_valid;
  logic tpow_we;
  logic [TmplIdxW-1:0] tpow_waddr;
  tpow_t tpow_wdata;
  logic tpow_re;
  logic [TmplIdxW-1:0] tpow_raddr;
  tpow_t tpow_rdata;
  logic hs_pow_we;
  logic [SessW+HsChainW-1:0] hs_pow_waddr;
  gblock_t hs_pow_wdata;

  // Valid bits live in flops, so no sweep is needed
  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  assign stat.inc = '0;
  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop = 1'b0;

  mz_ghash_arb u_arb (
      .clk(clk),
      .rst(rst),
      .fix_req(fix_req),
      .fix_a(fix_a),
      .fix_b(fix_b),
      .fix_ctx('0),
      .hs_req(hs_req),
      .hs_gnt(hs_gnt),
      .hs_a(hs_a),
      .hs_b(hs_b),
      .hs_ctx('0),
      .pre_req(pre_req),
      .pre_gnt(pre_gnt),
      .pre_a(pre_a),
      .pre_b(pre_b),
      .pre_ctx(pre_ctx),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag)
  );

  mz_ghash_pre u_pre (
      .clk(clk),
      .rst(rst),
      .install(install),
      .key(key),
      .ks_pre(ks_pre),
      .tmpl_busy(tmpl_busy),
      .tmpl(tmpl),
      .mul_req(pre_req),
      .mul_gnt(pre_gnt),
      .mul_a(pre_a),
      .mul_b(pre_b),
      .mul_ctx(pre_ctx),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag),
      .slot_we(slot_we),
      .slot_waddr(slot_waddr),
      .slot_wdata(slot_wdata),
      .slot_valid(slot_valid),
      .tpow_we(tpow_we),
      .tpow_waddr(tpow_waddr),
      .tpow_wdata(tpow_wdata),
      .hs_pow_we(hs_pow_we),
      .hs_pow_waddr(hs_pow_waddr),
      .hs_pow_wdata(hs_pow_wdata)
  );

  // Precompute slots and template powers, read at fire time. Both register
  // their ports per macro column, so their users drive them a stage early.
  mz_ram_1r1w #(
      .Depth(2 * CfgTemplates),
      .Width($bits(slot_t)),
      .InputRegs(1'b1)
  ) u_slots (
      .clk(clk),
      .we(slot_we),
      .waddr(slot_waddr),
      .wdata(slot_wdata),
      .re(slot_re),
      .raddr(slot_raddr),
      .rdata(slot_rdata)
  );

  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width($bits(tpow_t)),
      .InputRegs(1'b1)
  ) u_tpow (
      .clk(clk),
      .we(tpow_we),
      .waddr(tpow_waddr),
      .wdata(tpow_wdata),
      .re(tpow_re),
      .raddr(tpow_raddr),
      .rdata(tpow_rdata)
  );

  mz_ghash_fix u_fix (
      .clk(clk),
      .rst(rst),
      .fix(fix),
      .tag(tag),
      .slot_re(slot_re),
      .slot_raddr(slot_raddr),
      .slot_rdata(slot_rdata),
      .slot_valid(slot_valid),
      .tpow_re(tpow_re),
      .tpow_raddr(tpow_raddr),
      .tpow_rdata(tpow_rdata),
      .mul_req(fix_req),
      .mul_a(fix_a),
      .mul_b(fix_b),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag)
  );

  mz_ghash_hs u_hs (
      .clk(clk),
      .rst(rst),
      .hs(hs),
      .pow_we(hs_pow_we),
      .pow_waddr(hs_pow_waddr),
      .pow_wdata(hs_pow_wdata),
      .mul_req(hs_req),
      .mul_gnt(hs_gnt),
      .mul_a(hs_a),
      .mul_b(hs_b),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag)
  );

  // Slot readiness for the session table
  assign rdy.ready_all = slot_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      rdy.ready <= 1'b0;
    end else begin
      rdy.ready <= slot_valid[{TmplIdxW'(rdy.tmpl), rdy.slot}];
    end
  end

  // Pass keystream rebuilds on, which end the wait of fires on a given record
  always_ff @(posedge clk) begin
    if (rst) begin
      rdy.ks_built <= 1'b0;
    end else begin
      rdy.ks_built <= ks_pre.built;
    end
  end

  always_ff @(posedge clk) begin
    rdy.ks_built_sid  <= ks_pre.built_sid;
    rdy.ks_built_slot <= ks_pre.built_slot;
    rdy.ks_built_rec  <= ks_pre.built_rec;
  end
endmodule
