// Patched-block list of a loaded template

module mz_ghash_blist
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1
) (
    input logic clk,
    input logic rst,

    input logic [BodyBlocks-1:0] load_blocks,
    input logic [TmplLenW-1:0] load_len,
    input logic [TmplIdxW-1:0] load_tmpl,
    input logic load_apply,

    output logic desc_we,
    output logic [TmplIdxW-1:0] desc_waddr,
    output blk_desc_t desc_load,
    output logic [BodyBlocks-1:0] desc_blocks
);
  blk_desc_t desc_next;
  logic [BodyBlocks-1:0] blocks_q;
  logic [BodyBlocks-1:0][BlkCountW-1:0] rank;
  logic [BlkCountW-1:0] count;
  logic [TmplLenW-1:0] len_q;

  // The block list keeps the first MaxPatchedBlocks patched blocks
  function automatic logic blocks_counted(input logic [BlkCountW-1:0] below);
    return below < BlkCountW'(MaxPatchedBlocks);
  endfunction

  function automatic logic [BlkCountW-1:0] counted_sum(input logic [BlkCountW-1:0] low,
                                                       input logic [BlkCountW-1:0] high);
    logic [BlkCountW:0] total;
    total = {1'b0, low} + {1'b0, high};
    return (total > (BlkCountW + 1)'(MaxPatchedBlocks)) ? BlkCountW'(MaxPatchedBlocks)
        : BlkCountW'(total);
  endfunction

  // Compact the patched-block list over two stages, then write it to the
  // descriptor RAMs. A block is entry k when k patched blocks lie below it.
  // The two halves of the body are counted side by side.
  always_ff @(posedge clk) begin
    logic [BlkCountW-1:0] low;
    logic [BlkCountW-1:0] high;
    low  = '0;
    high = '0;
    for (int b = 0; b < BodyBlocks / 2; b++) begin
      rank[b] <= low;
      if (blocks_counted(low) && load_blocks[b]) begin
        low = low + 1'b1;
      end
    end
    for (int b = BodyBlocks / 2; b < BodyBlocks; b++) begin
      rank[b] <= counted_sum(low, high);
      if (blocks_counted(high) && load_blocks[b]) begin
        high = high + 1'b1;
      end
    end
    count <= counted_sum(low, high);
    blocks_q <= load_blocks;
    len_q <= load_len;
  end

  always_comb begin
    desc_next.len   = len_q;
    desc_next.count = count;
    desc_next.index = '0;
    for (int b = 0; b < BodyBlocks; b++) begin
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        if (blocks_q[b] && rank[b] == BlkCountW'(k)) begin
          desc_next.index[k] = desc_next.index[k] | BlkIdxW'(b);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_we <= 1'b0;
    end else begin
      desc_we <= load_apply;
    end
  end

  always_ff @(posedge clk) begin
    desc_load   <= desc_next;
    desc_blocks <= blocks_q;
    desc_waddr  <= load_tmpl;
  end
endmodule
