// Ciphertext pass and slot finish of the template precompute

// Each armed template of the record is read row by row, XORed with the
// keystream and summed. The finish step multiplies the record part of its
// length by H^2, adds the template part and E_K(J0), and writes the slot.
module mz_ghash_pass
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned SlotAddrW = TmplIdxW + 1,
    localparam int unsigned RowW = 3,
    localparam int unsigned FinDepth = 8,
    localparam int unsigned FinCountW = $clog2(FinDepth + 1),
    localparam int unsigned InflightW = 4
) (
    input logic clk,
    input logic rst,

    // Record under build
    input logic job_slot,
    input rec_t job_rec,
    input gblock_t [KsBlocksPerRecord-1:0] stream,
    input gblock_t [RecBlocks-1:0] chain,
    input logic [RecBlocks-1:0] chain_valid,
    input gblock_t h2,

    // Templates to pass
    input logic tmpl_valid,
    output logic tmpl_ready,
    input logic [TmplIdxW-1:0] tmpl_index,
    input blk_desc_t tmpl_desc,
    input logic [BodyBlocks-1:0] tmpl_blocks,
    output logic busy,

    output logic row_req,
    input logic row_gnt,
    output logic [TmplIdxW-1:0] row_tmpl,
    output logic [1:0] row_index,
    input logic [511:0] row_data,

    output logic mul_req,
    input logic mul_gnt,
    output gblock_t mul_a,
    output gblock_t mul_b,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag,

    output logic t0_re,
    output logic [TmplIdxW-1:0] t0_raddr,
    input gblock_t t0_rdata,

    output logic slot_we,
    output logic [SlotAddrW-1:0] slot_waddr,
    output slot_t slot_wdata,
    output logic [TmplIdxW-1:0] slot_tmpl
);
  typedef struct packed {
    logic [TmplIdxW-1:0] tmpl;
    blk_desc_t desc;
    logic [BodyBlocks-1:0] blocks;
    logic [RowW-1:0] row;
    logic real_row;
    logic last;
  } row_t;

  typedef struct packed {
    logic [TmplIdxW-1:0] tmpl;
    blk_desc_t desc;
    logic [SumW-1:0] sum;
  } fin_t;

  // Issue
  logic cur_valid;
  logic [TmplIdxW-1:0] cur_tmpl;
  blk_desc_t cur_desc;
  logic [BodyBlocks-1:0] cur_blocks;
  logic [RowW-1:0] cur_row;
  logic [RowW-1:0] cur_last_row;
  logic cur_real;
  logic credit_ok;
  logic issue;
  logic [InflightW-1:0] inflight;

  logic [RowLatency:1] row_valid;
  row_t [RowLatency:1] row_info;

  // Ciphertext of a row, then its sum, then the template total
  logic c1_valid;
  row_t c1_info;
  gblock_t [RowBlocks-1:0] c1_cipher;
  logic c2_valid;
  // The finish needs the template and row, not the row's block flags
  /* verilator lint_off UNUSEDSIGNAL */
  row_t c2_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SumW-1:0] c2_sum;
  logic [SumW-1:0] total;

  logic fin_push;
  fin_t fin_wdata;
  fin_t fin_head;
  logic fin_empty;
  logic [FinCountW-1:0] fin_count;
  logic unused_fin_full;
  logic fin_go;
  logic [BlkIdxW-1:0] fin_n;

  logic [MulLatency:1] fp_valid;
  fin_t [MulLatency:1] fp_info;
  gblock_t [MulLatency:2] fp_t0;
  gblock_t [MaxPatchedBlocks-1:0] fp_stream_next;
  gblock_t [MulLatency:3][MaxPatchedBlocks-1:0] fp_stream;
  gblock_t res_product;

  // Take a template once the previous one has issued its last row
  assign tmpl_ready = !cur_valid || (issue && cur_row == cur_last_row);

  always_ff @(posedge clk) begin
    if (rst) begin
      cur_valid <= 1'b0;
      cur_row   <= '0;
    end else if (tmpl_valid && tmpl_ready) begin
      cur_valid <= 1'b1;
      cur_row   <= '0;
    end else if (issue) begin
      if (cur_row == cur_last_row) begin
        cur_valid <= 1'b0;
      end
      cur_row <= cur_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tmpl_valid && tmpl_ready) begin
      cur_tmpl <= tmpl_index;
      cur_desc <= tmpl_desc;
      cur_blocks <= tmpl_blocks;
      cur_last_row <= RowW'(tmpl_desc.len >> 6);
    end
  end

  // A row past the stored body only holds the content type
  assign cur_real = ((TmplLenW + 1)'(cur_row) << 6) < (TmplLenW + 1)'(cur_desc.len);

  // Keep room in the finish queue for every row in flight
  assign credit_ok = (FinCountW + 1)'(fin_count) + (FinCountW + 1)'(inflight)
      < (FinCountW + 1)'(FinDepth);
  assign row_req = cur_valid && cur_real && credit_ok;
  assign row_tmpl = cur_tmpl;
  assign row_index = cur_row[1:0];
  assign issue = cur_valid && credit_ok && (!cur_real || row_gnt);

  always_ff @(posedge clk) begin
    if (rst) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + InflightW'(issue) - InflightW'(c2_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      row_valid <= '0;
    end else begin
      row_valid <= {row_valid[RowLatency-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    row_info <= {
      row_info[RowLatency-1:1],
      row_t
'{
          tmpl: cur_tmpl,
          desc: cur_desc,
          blocks: cur_blocks,
          row: cur_row,
          real_row: cur_real,
          last: cur_row == cur_last_row
      }
    };
  end

  // Encrypt the row, with patched blocks left out of the sum
  always_ff @(posedge clk) begin
    row_t info;
    info = row_info[RowLatency];
    for (int i = 0; i < RowBlocks; i++) begin
      logic [BlkIdxW:0] b;
      gblock_t plain;
      b = (BlkIdxW + 1)'(info.row) * (BlkIdxW + 1)'(RowBlocks) + (BlkIdxW + 1)'(i);
      plain = info.real_row ? row_data[128*i+:128] : '0;
      if (b >= (BlkIdxW + 1)'(RecBlocks)) begin
        c1_cipher[i] <= '0;
      end else if (b < (BlkIdxW + 1)'(BodyBlocks) && info.blocks[b[$clog2(BodyBlocks)-1:0]]) begin
        c1_cipher[i] <= '0;
      end else begin
        c1_cipher[i] <= record_bytes(plain, BlkIdxW'(b), info.desc.len, 1'b1) ^
            stream_bytes(stream[b+1], BlkIdxW'(b), info.desc.len);
      end
    end
    c1_info <= info;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= row_valid[RowLatency];
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [SumW-1:0] row_sum;
    row_sum = '0;
    for (int i = 0; i < RowBlocks; i++) begin
      row_sum = row_sum + block_sum(c1_cipher[i], 1'b1);
    end
    c2_sum  <= row_sum;
    c2_info <= c1_info;
  end

  // Add the rows of a template and queue it for its finish
  always_ff @(posedge clk) begin
    if (c2_valid) begin
      total <= (c2_info.row == '0) ? c2_sum : total + c2_sum;
    end
  end

  assign fin_push = c2_valid && c2_info.last;
  assign fin_wdata = '{
          tmpl: c2_info.tmpl,
          desc: c2_info.desc,
          sum: ((c2_info.row == '0) ? c2_sum : total + c2_sum) + header_sum(c2_info.desc.len)
      };

  mz_fifo #(
      .Width($bits(fin_t)),
      .Depth(FinDepth)
  ) u_fin (
      .clk  (clk),
      .rst  (rst),
      .push (fin_push),
      .wdata(fin_wdata),
      .pop  (fin_go),
      .rdata(fin_head),
      .empty(fin_empty),
      .full (unused_fin_full),
      .count(fin_count)
  );

  // Finish: (Y_(n-1) + last keystream block) * H^2, once the chain has it
  assign fin_n = record_blocks(fin_head.desc.len);
  assign mul_req = !fin_empty && chain_valid[fin_n-1];
  assign mul_a = chain[fin_n-1] ^ stream_bytes(stream[fin_n], fin_n - 1'b1, fin_head.desc.len);
  assign mul_b = h2;
  assign fin_go = mul_req && mul_gnt;

  assign t0_re = fin_go;
  assign t0_raddr = fin_head.tmpl;

  always_ff @(posedge clk) begin
    if (rst) begin
      fp_valid <= '0;
    end else begin
      fp_valid <= {fp_valid[MulLatency-1:1], fin_go};
    end
  end

  always_ff @(posedge clk) begin
    fp_info <= {fp_info[MulLatency-1:1], fin_head};
  end

  // Template part and the keystream of the patched blocks, ready before the product
  always_comb begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      fp_stream_next[k] = stream[fp_info[2].desc.index[k]+1];
    end
  end

  always_ff @(posedge clk) begin
    fp_t0 <= {fp_t0[MulLatency-1:2], t0_rdata};
    fp_stream <= {fp_stream[MulLatency-1:3], fp_stream_next};
  end

  always_comb begin
    res_product = '0;
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_PRE && res_tag[l].ctx == '1) begin
        res_product = res_p[l];
      end
    end
  end

  assign slot_we = fp_valid[MulLatency];
  assign slot_tmpl = fp_info[MulLatency].tmpl;
  assign slot_waddr = {fp_info[MulLatency].tmpl, job_slot};
  assign slot_wdata = '{
          rec: job_rec,
          tag_base: res_product ^ fp_t0[MulLatency] ^ stream[0],
          sum: fold_sum(fp_info[MulLatency].sum),
          stream: fp_stream[MulLatency]
      };

  assign busy = cur_valid || inflight != '0 || !fin_empty || fp_valid != '0;
endmodule
