// Host-send GHASH over interleaved Horner chains

// Block k of a record goes to chain k mod 8, whose accumulator is kept per
// session in RAM: acc = acc * H^8 + X. Chain c then holds the sum of its
// blocks times H^(k_last - k), so the tag is the sum over the chains of
// acc_c * H^(m - k_last(c)) plus the mask, for a record of m blocks. The
// final reads start right after the last block, oldest chain first, because
// each chain's last product is written back before its final read. Blocks
// are taken again while the final products return, except a last block,
// because the tag accumulator is shared.
module mz_ghash_hs
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned AccAddrW = SessW + HsChainW
) (
    input logic clk,
    input logic rst,

    mz_hs_tag_if.dst hs,

    // Powers H^1 to H^8 of each session, written by the precompute engine
    input logic pow_we,
    input logic [AccAddrW-1:0] pow_waddr,
    input gblock_t pow_wdata,

    output logic mul_req,
    input logic mul_gnt,
    output gblock_t mul_a,
    output gblock_t mul_b,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag
);
  typedef enum logic {
    HS_RUN,
    HS_FINAL
  } hs_state_e;

  typedef struct packed {
    logic final_op;
    logic [SessW-1:0] sid;
    logic [HsChainW-1:0] chain;
    logic zero;
    gblock_t data;
  } op_t;

  hs_state_e state;
  logic [CfgSessions-1:0][HsCountW-1:0] count;

  logic take;
  logic [SessW-1:0] take_sid;
  logic [HsCountW-1:0] take_index;

  logic [SessW-1:0] rec_sid;
  logic [HsCountW-1:0] rec_blocks;
  gblock_t final_acc;
  logic [HsChainW:0] final_issued;
  logic [HsChainW:0] final_returned;
  logic [HsChainW-1:0] final_chain;
  logic [HsChainW-1:0] final_power;
  logic final_zero;
  logic final_read;
  logic tag_pending;
  logic tag_out;

  logic s0_read;
  logic [AccAddrW-1:0] acc_raddr;
  logic [AccAddrW-1:0] pow_raddr;
  gblock_t acc_rdata;
  gblock_t pow_rdata;

  logic s1_valid;
  op_t s1_op;
  logic s1_go;
  logic s1_free;

  logic [MulLatency:1] pipe_valid;
  op_t [MulLatency:1] pipe_op;

  logic res_hit;
  gblock_t res_product;
  logic acc_we;
  logic [AccAddrW-1:0] acc_waddr;
  gblock_t acc_wdata;

  // Blocks enter while no final read is due. The cycle before a tag is
  // refused to every block, so that a tag never meets a taken block.
  assign s1_free = !s1_valid || s1_go;
  assign tag_out = tag_pending && (final_returned == (HsChainW + 1)'(HsChains));
  assign hs.ready = (state == HS_RUN) && s1_free && !tag_out && !(tag_pending && hs.last);
  assign take = hs.valid && hs.ready;
  assign take_sid = SessW'(hs.sid);
  assign take_index = hs.first ? '0 : count[take_sid];

  // Step each session's own count, so the session of a block only enables
  // a write and does not select the count it adds to
  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        if (take && take_sid == SessW'(s)) begin
          count[s] <= hs.first ? HsCountW'(1) : count[s] + HsCountW'(1);
        end
      end
    end
  end

  // Final read j takes chain (m + j) mod 8, whose last block is m - 8 + j, with H^(8 - j).
  // A record of fewer than 8 blocks leaves its first 8 - m of these chains empty.
  assign final_read = (state == HS_FINAL) && s1_free && final_issued <= (HsChainW + 1)'(HsChains - 1);
  assign final_chain = HsChainW'(rec_blocks) + HsChainW'(final_issued);
  assign final_power = HsChainW'(HsChains - 1) - HsChainW'(final_issued);
  assign final_zero = (rec_blocks < HsCountW'(HsChains)) &&
      ((HsCountW + 1)'(final_issued) + (HsCountW + 1)'(rec_blocks) < (HsCountW + 1)'(HsChains));

  // Stage 0: read the chain accumulator and the power
  assign s0_read = take || final_read;
  always_comb begin
    if (final_read) begin
      acc_raddr = {rec_sid, final_chain};
      pow_raddr = {rec_sid, final_power};
    end else begin
      acc_raddr = {take_sid, HsChainW'(take_index)};
      pow_raddr = {take_sid, HsChainW'(HsChains - 1)};
    end
  end

  mz_ram_1r1w #(
      .Depth(CfgSessions * HsChains),
      .Width(128)
  ) u_acc (
      .clk(clk),
      .we(acc_we),
      .waddr(acc_waddr),
      .wdata(acc_wdata),
      .re(s0_read),
      .raddr(acc_raddr),
      .rdata(acc_rdata)
  );

  mz_ram_1r1w #(
      .Depth(CfgSessions * HsChains),
      .Width(128)
  ) u_pow (
      .clk(clk),
      .we(pow_we),
      .waddr(pow_waddr),
      .wdata(pow_wdata),
      .re(s0_read),
      .raddr(pow_raddr),
      .rdata(pow_rdata)
  );

  // Stage 1: multiply, held until a lane is free
  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else if (s1_free) begin
      s1_valid <= s0_read;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_free && s0_read) begin
      if (final_read) begin
        s1_op <= '{
            final_op: 1'b1,
            sid: rec_sid,
            chain: final_chain,
            zero: final_zero,
            data: '0
        };
      end else begin
        s1_op <= '{
            final_op: 1'b0,
            sid: take_sid,
            chain: HsChainW'(take_index),
            zero: take_index < HsCountW'(HsChains),
            data: hs.data
        };
      end
    end
  end

  assign mul_req = s1_valid;
  assign mul_a   = s1_op.zero ? '0 : acc_rdata;
  assign mul_b   = pow_rdata;
  assign s1_go   = s1_valid && mul_gnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[MulLatency-1:1], s1_go};
    end
  end

  always_ff @(posedge clk) begin
    pipe_op <= {pipe_op[MulLatency-1:1], s1_op};
  end

  // Pick this unit's product off the lanes
  always_comb begin
    res_hit = 1'b0;
    res_product = '0;
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_HS) begin
        res_hit = 1'b1;
        res_product = res_p[l];
      end
    end
  end

  // Write the chain back, or gather a final product
  assign acc_we = pipe_valid[MulLatency] && !pipe_op[MulLatency].final_op;
  assign acc_waddr = {pipe_op[MulLatency].sid, pipe_op[MulLatency].chain};
  assign acc_wdata = res_product ^ pipe_op[MulLatency].data;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= HS_RUN;
      final_issued <= '0;
      final_returned <= '0;
      rec_sid <= '0;
      rec_blocks <= '0;
    end else begin
      unique case (state)
        HS_RUN: begin
          if (take && hs.last) begin
            state <= HS_FINAL;
            rec_sid <= take_sid;
            rec_blocks <= take_index + HsCountW'(1);
            final_issued <= '0;
            final_returned <= '0;
          end
        end
        HS_FINAL: begin
          if (final_read) begin
            final_issued <= final_issued + 1'b1;
          end
          if (final_read && final_issued == (HsChainW + 1)'(HsChains - 1)) begin
            state <= HS_RUN;
          end
        end
        default: state <= HS_RUN;
      endcase
      if (pipe_valid[MulLatency] && pipe_op[MulLatency].final_op) begin
        final_returned <= final_returned + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && hs.last) begin
      final_acc <= hs.mask;
    end else if (pipe_valid[MulLatency] && pipe_op[MulLatency].final_op) begin
      final_acc <= final_acc ^ res_product;
    end
  end

  // Tag out once all eight products are in
  always_ff @(posedge clk) begin
    if (rst) begin
      tag_pending  <= 1'b0;
      hs.tag_valid <= 1'b0;
    end else begin
      if (take && hs.last) begin
        tag_pending <= 1'b1;
      end else if (tag_out) begin
        tag_pending <= 1'b0;
      end
      hs.tag_valid <= tag_out;
    end
  end

  always_ff @(posedge clk) begin
    hs.tag_sid <= sid_t'(rec_sid);
    hs.tag <= final_acc;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_hit;
  assign unused_hit = res_hit;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
