// AES cipher pipeline, 28 stages

// The block enters already whitened with round key 0. Round r reads its key
// from round-key RAM r as the block enters the round, so the data is ready in
// the second stage of the round.
module mz_aes_pipe
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input block_t in_state,
    input blk_tag_t in_tag,

    output logic [Rounds:1] rk_re,
    output logic [Rounds:1][SessW-1:0] rk_raddr,
    input block_t [Rounds:1] rk_rdata,

    output logic out_valid,
    output block_t out_state,
    output blk_tag_t out_tag
);
  logic [Rounds:0] valid;
  block_t [Rounds:0] state;
  block_t [Rounds:0] mapped;
  blk_tag_t [Rounds:0] tag;

  assign valid[0] = in_valid;
  assign state[0] = in_state;
  assign mapped[0] = '0;
  assign tag[0] = in_tag;

  for (genvar r = 1; r <= Rounds; r++) begin : g_round
    mz_aes_round #(
        .Round(r)
    ) u_round (
        .clk(clk),
        .rst(rst),
        .in_valid(valid[r-1]),
        .in_state(state[r-1]),
        .in_mapped(mapped[r-1]),
        .in_tag(tag[r-1]),
        .rk_re(rk_re[r]),
        .rk_raddr(rk_raddr[r]),
        .rk_rdata(rk_rdata[r]),
        .out_valid(valid[r]),
        .out_state(state[r]),
        .out_mapped(mapped[r]),
        .out_tag(tag[r])
    );
  end

  // The last round's mapped state has no reader
  logic unused_mapped;

  assign unused_mapped = ^mapped[Rounds];

  assign out_valid = valid[Rounds];
  assign out_state = state[Rounds];
  assign out_tag = tag[Rounds];
endmodule
