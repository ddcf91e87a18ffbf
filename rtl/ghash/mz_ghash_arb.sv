// Multiplier lanes and their arbitration

// Fire corrections come first, then the host-send chains, then the
// precompute engine, whose two requests take turns for a lane left over.
module mz_ghash_arb
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned Requests = 5
) (
    input logic clk,
    input logic rst,

    input logic [1:0] fix_req,
    input gblock_t [1:0] fix_a,
    input gblock_t [1:0] fix_b,
    input logic [1:0][MulCtxW-1:0] fix_ctx,

    input logic hs_req,
    output logic hs_gnt,
    input gblock_t hs_a,
    input gblock_t hs_b,
    input logic [MulCtxW-1:0] hs_ctx,

    input logic [1:0] pre_req,
    output logic [1:0] pre_gnt,
    input gblock_t [1:0] pre_a,
    input gblock_t [1:0] pre_b,
    input logic [1:0][MulCtxW-1:0] pre_ctx,

    output logic [MulLanes-1:0] res_valid,
    output gblock_t [MulLanes-1:0] res_p,
    output mul_tag_t [MulLanes-1:0] res_tag
);
  logic pre_turn;
  logic [Requests-1:0] req;
  gblock_t [Requests-1:0] a;
  gblock_t [Requests-1:0] b;
  mul_tag_t [Requests-1:0] tag;
  // Fire corrections are always granted, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Requests-1:0] gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [MulLanes-1:0] lane_valid;
  gblock_t [MulLanes-1:0] lane_a;
  gblock_t [MulLanes-1:0] lane_b;
  mul_tag_t [MulLanes-1:0] lane_tag;

  logic [MulLanes-1:0] op_valid;
  gblock_t [MulLanes-1:0] op_a;
  gblock_t [MulLanes-1:0] op_b;
  mul_tag_t [MulLanes-1:0] op_tag;

  // Requests in priority order
  always_comb begin
    req = {
      pre_turn ? pre_req[0] : pre_req[1],
      pre_turn ? pre_req[1] : pre_req[0],
      hs_req,
      fix_req[1],
      fix_req[0]
    };
    a = {pre_turn ? pre_a[0] : pre_a[1], pre_turn ? pre_a[1] : pre_a[0], hs_a, fix_a[1], fix_a[0]};
    b = {pre_turn ? pre_b[0] : pre_b[1], pre_turn ? pre_b[1] : pre_b[0], hs_b, fix_b[1], fix_b[0]};
    tag[0] = '{client: CLIENT_FIX, ctx: fix_ctx[0]};
    tag[1] = '{client: CLIENT_FIX, ctx: fix_ctx[1]};
    tag[2] = '{client: CLIENT_HS, ctx: hs_ctx};
    tag[3] = '{client: CLIENT_PRE, ctx: pre_turn ? pre_ctx[1] : pre_ctx[0]};
    tag[4] = '{client: CLIENT_PRE, ctx: pre_turn ? pre_ctx[0] : pre_ctx[1]};
  end

  // Give the lanes to the first two requests
  always_comb begin
    int unsigned taken;
    taken = 0;
    gnt = '0;
    lane_valid = '0;
    lane_a = '0;
    lane_b = '0;
    lane_tag = '0;
    for (int r = 0; r < Requests; r++) begin
      if (req[r] && taken < MulLanes) begin
        gnt[r] = 1'b1;
        lane_valid[taken] = 1'b1;
        lane_a[taken] = a[r];
        lane_b[taken] = b[r];
        lane_tag[taken] = tag[r];
        taken++;
      end
    end
  end

  assign hs_gnt  = gnt[2];
  assign pre_gnt = pre_turn ? {gnt[3], gnt[4]} : {gnt[4], gnt[3]};

  // Swap the precompute order when one of its two requests lost
  always_ff @(posedge clk) begin
    if (rst) begin
      pre_turn <= 1'b0;
    end else if (pre_req == 2'b11 && pre_gnt != 2'b11) begin
      pre_turn <= !pre_turn;
    end
  end

  // Register the operands
  always_ff @(posedge clk) begin
    if (rst) begin
      op_valid <= '0;
    end else begin
      op_valid <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    op_a   <= lane_a;
    op_b   <= lane_b;
    op_tag <= lane_tag;
  end

  for (genvar l = 0; l < MulLanes; l++) begin : g_lane
    mz_ghash_mul u_mul (
        .clk(clk),
        .rst(rst),
        .in_valid(op_valid[l]),
        .in_a(op_a[l]),
        .in_b(op_b[l]),
        .in_tag(op_tag[l]),
        .out_valid(res_valid[l]),
        .out_p(res_p[l]),
        .out_tag(res_tag[l])
    );
  end
endmodule
