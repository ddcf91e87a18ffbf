// Ciphertext sums and slot finishes of the record builds

module mz_ghash_pass
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned SlotAddrW = TmplIdxW + 1,
    localparam int unsigned RowW = 3,
    localparam int unsigned FinDepth = 32,
    localparam int unsigned FinCountW = $clog2(FinDepth + 1),
    localparam int unsigned InflightW = 4
) (
    input logic clk,
    input logic rst,

    // Records under build
    input logic [BuildContexts-1:0] killed,
    input logic [BuildContexts-1:0][KsBlocksPerRecord-1:0] stream_have,
    input logic [BuildContexts-1:0] ctx_slot,
    input rec_t [BuildContexts-1:0] ctx_rec,
    input gblock_t [BuildContexts-1:0][KsBlocksPerRecord-1:0] stream,
    input gblock_t [BuildContexts-1:0][ChainSteps:0] chain,
    input logic [BuildContexts-1:0][ChainSteps:0] chain_valid,
    input gblock_t [BuildContexts-1:0] h2,

    // Templates to pass
    input logic tmpl_valid,
    output logic tmpl_ready,
    input logic [CtxW-1:0] tmpl_ctx,
    input logic [TmplIdxW-1:0] tmpl_index,
    input logic [LoadW-1:0] tmpl_load,
    input blk_desc_t tmpl_desc,
    input logic [BodyBlocks-1:0] tmpl_blocks,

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
    output logic [TmplIdxW-1:0] slot_tmpl,
    output logic [CtxW-1:0] slot_ctx,
    output logic [LoadW-1:0] slot_load,
    output logic slot_drop
);
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [TmplIdxW-1:0] tmpl;
    logic [LoadW-1:0] load;
    blk_desc_t desc;
    logic [BodyBlocks-1:0] blocks;
    logic [RowW-1:0] row;
    logic real_row;
    logic last;
  } row_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [TmplIdxW-1:0] tmpl;
    logic [LoadW-1:0] load;
    blk_desc_t desc;
    logic [SumW-1:0] sum;
  } fin_t;

  // A queued finish keeps the two last addends of its sum, which are added
  // as it leaves, so the queue write starts from registers
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [TmplIdxW-1:0] tmpl;
    logic [LoadW-1:0] load;
    blk_desc_t desc;
    logic [SumW-1:0] sum_rows;
    logic [SumW-1:0] sum_last;
  } queued_t;

  typedef struct packed {
    fin_t fin;
    logic drop;
  } fp_t;

  // Issue
  logic accept;
  logic cur_valid;
  logic [CtxW-1:0] cur_ctx;
  logic [LoadW-1:0] cur_load;
  logic [TmplIdxW-1:0] cur_tmpl;
  blk_desc_t cur_desc;
  logic [BodyBlocks-1:0] cur_blocks;
  logic [RowW-1:0] cur_row;
  logic [RowW-1:0] cur_last_row;
  logic [KsBlocksPerRecord-1:0] cur_need;
  logic [KsBlocksPerRecord-1:0] cur_row_need;
  logic cur_real;
  logic [SumW-1:0] c1_type;
  logic row_stream_ok;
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
  logic [SumW-1:0] c2_start;
  logic [SumW-1:0] total;

  logic fin_push;
  logic fin_store;
  logic fin_take;
  queued_t fin_cand;
  logic head_valid;
  queued_t head;
  logic head_free;
  logic head_load;
  queued_t fin_wdata;
  queued_t fin_head;
  logic fin_empty;
  logic [FinCountW-1:0] fin_count;
  logic unused_fin_full;
  logic fin_go;
  logic fin_pop;
  logic op_valid;
  logic op_go;
  fp_t op_info;
  gblock_t op_a;
  gblock_t op_b;
  logic op_spare_valid;
  fp_t op_spare_info;
  gblock_t op_spare_a;
  gblock_t op_spare_b;
  fp_t new_info;
  gblock_t new_a;
  gblock_t new_b;
  logic fin_drop;
  logic fin_ready;
  logic head_ready;
  logic wdata_ready;
  logic [BlkIdxW-1:0] fin_n;

  logic [MulLatency:1] fp_valid;
  fp_t [MulLatency:1] fp_info;
  gblock_t [MulLatency:2] fp_t0;
  gblock_t [MaxPatchedBlocks-1:0] fp_stream_next;
  gblock_t [MulLatency:3][MaxPatchedBlocks-1:0] fp_stream;
  gblock_t res_product;

  // A body of whole 64-byte rows would need a row for its content type
  // alone. Its content type is summed with the last stored row instead, so
  // that every 256-byte template takes four row cycles.
  function automatic logic whole_rows(input logic [TmplLenW-1:0] len);
    return len != '0 && len[5:0] == '0;
  endfunction

  // Keystream blocks of a record: E_K(J0) and the body up to the content type
  function automatic logic [KsBlocksPerRecord-1:0] record_mask(input logic [TmplLenW-1:0] len);
    logic [KsBlocksPerRecord-1:0] mask;
    for (int k = 0; k < KsBlocksPerRecord; k++) begin
      mask[k] = BlkIdxW'(k) <= record_blocks(len);
    end
    return mask;
  endfunction

  // Take a template once the previous one has issued its last row
  assign tmpl_ready = !cur_valid || (issue && cur_row == cur_last_row);
  assign accept = tmpl_valid && tmpl_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      cur_valid <= 1'b0;
      cur_row   <= '0;
    end else if (accept) begin
      cur_valid <= 1'b1;
      cur_row   <= '0;
    end else if (issue) begin
      if (cur_row == cur_last_row) begin
        cur_valid <= 1'b0;
      end
      cur_row <= cur_row + 1'b1;
    end
  end

  // Keep the keystream blocks that the template and its next row wait for
  always_ff @(posedge clk) begin
    if (accept) begin
      cur_need <= record_mask(tmpl_desc.len);
      cur_row_need <= KsBlocksPerRecord'({RowBlocks{1'b1}}) << 1;
    end else if (issue) begin
      cur_row_need <= cur_row_need << RowBlocks;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cur_ctx <= tmpl_ctx;
      cur_load <= tmpl_load;
      cur_tmpl <= tmpl_index;
      cur_desc <= tmpl_desc;
      cur_blocks <= tmpl_blocks;
      cur_last_row <= RowW'(tmpl_desc.len >> 6) - RowW'(whole_rows(tmpl_desc.len));
    end
  end

  // A row past the stored body only holds the content type
  assign cur_real = ((TmplLenW + 1)'(cur_row) << 6) < (TmplLenW + 1)'(cur_desc.len);

  // Keep room in the finish queue for every row in flight
  assign credit_ok = (FinCountW + 1)'(fin_count) + (FinCountW + 1)'(inflight)
      < (FinCountW + 1)'(FinDepth);
  // A row waits for the keystream of its four blocks, the last row for
  // every block up to the content type
  always_comb begin
    row_stream_ok = killed[cur_ctx] || (stream_have[cur_ctx] & cur_need) == cur_need;
    if (cur_row < RowW'(StoredRows) && cur_row != cur_last_row) begin
      row_stream_ok = row_stream_ok || (stream_have[cur_ctx] & cur_row_need) == cur_row_need;
    end
  end

  assign row_req = cur_valid && cur_real && credit_ok && row_stream_ok;
  assign row_tmpl = cur_tmpl;
  assign row_index = cur_row[1:0];
  assign issue = cur_valid && credit_ok && row_stream_ok && (!cur_real || row_gnt);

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
          ctx: cur_ctx,
          tmpl: cur_tmpl,
          load: cur_load,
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
            stream_bytes(stream[info.ctx][b+1], BlkIdxW'(b), info.desc.len);
      end
    end
    c1_info <= info;

    // Add the content type of a body of whole rows with its last row
    c1_type <= '0;
    if (info.last && whole_rows(info.desc.len)) begin
      c1_type <= SumW'(8'h17 ^ stream[info.ctx][info.desc.len[TmplLenW-1:4]+1][7:0]);
    end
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
    row_sum = c1_type;
    for (int i = 0; i < RowBlocks; i++) begin
      row_sum = row_sum + block_sum(c1_cipher[i], 1'b1);
    end
    c2_sum  <= row_sum;
    c2_info <= c1_info;
  end

  // Start each template's total with its TLS header words, formed a cycle
  // ahead, so the queue write takes a single add
  always_ff @(posedge clk) begin
    c2_start <= header_sum(c1_info.desc.len);
  end

  // Add the rows of a template and queue it for its finish
  always_ff @(posedge clk) begin
    if (c2_valid) begin
      total <= ((c2_info.row == '0) ? c2_start : total) + c2_sum;
    end
  end

  assign fin_push = c2_valid && c2_info.last;
  assign fin_wdata = '{
          ctx: c2_info.ctx,
          tmpl: c2_info.tmpl,
          load: c2_info.load,
          desc: c2_info.desc,
          sum_rows: (c2_info.row == '0) ? c2_start : total,
          sum_last: c2_sum
      };

  mz_fifo #(
      .Width($bits(queued_t)),
      .Depth(FinDepth)
  ) u_fin (
      .clk  (clk),
      .rst  (rst),
      .push (fin_store),
      .wdata(fin_wdata),
      .pop  (fin_pop),
      .rdata(fin_head),
      .empty(fin_empty),
      .full (unused_fin_full),
      .count(fin_count)
  );

  // Finish: (Y_(n-1) + last keystream block) * H^2, once the chain has it. A
  // finish of a voided build skips the multiplier and keeps its place in the
  // pipe. Loads and disarms are checked at the slot write. The oldest template
  // waits in a head register in front of the queue. With the head and the
  // queue empty, a template is finished straight from the sum stage.
  assign fin_cand = head_valid ? head : fin_wdata;
  assign fin_n = record_blocks(fin_cand.desc.len);
  assign fin_drop = head_valid ? killed[head.ctx] : killed[fin_wdata.ctx];
  assign fin_ready = head_valid ? head_ready : wdata_ready;

  // Check the head and the sum stage apart, so the choice comes last: the
  // chain holds Y[n-1] and the keystream is there up to the content type
  always_comb begin
    logic [KsBlocksPerRecord-1:0] need;
    need = record_mask(head.desc.len);
    head_ready = chain_valid[head.ctx][record_blocks(head.desc.len)-1] &&
        (stream_have[head.ctx] & need) == need;
    need = record_mask(fin_wdata.desc.len);
    wdata_ready = chain_valid[fin_wdata.ctx][record_blocks(fin_wdata.desc.len)-1] &&
        (stream_have[fin_wdata.ctx] & need) == need;
  end

  // Form the operand a cycle ahead of the request, so that the lane request
  // starts from registers. A second operand register behind it takes a
  // finish while the first waits for its lane, so the take never waits on
  // the grant of the same cycle.
  assign op_go = op_valid && (op_info.drop || mul_gnt);
  assign fin_take = (head_valid || (fin_empty && fin_push)) && (fin_drop || fin_ready)
      && !op_spare_valid;

  // Refill the head from the queue, or from the sum stage when both are
  // empty. The queue write is decided from registers alone, because its
  // enable reaches every entry.
  assign head_free = !head_valid || fin_take;
  assign fin_pop = head_free && !fin_empty;
  assign fin_store = fin_push && (head_valid || !fin_empty);
  assign head_load = fin_push && !head_valid && fin_empty && !fin_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= fin_pop || head_load || (head_valid && !fin_take);
    end
  end

  always_ff @(posedge clk) begin
    if (fin_pop) begin
      head <= fin_head;
    end else if (head_load) begin
      head <= fin_wdata;
    end
  end

  assign new_info = '{
          fin: '{
              ctx: fin_cand.ctx,
              tmpl: fin_cand.tmpl,
              load: fin_cand.load,
              desc: fin_cand.desc,
              sum: fin_cand.sum_rows + fin_cand.sum_last
          },
          drop: fin_drop
      };
  assign new_a = chain[fin_cand.ctx][fin_n-1] ^ stream_bytes(
      stream[fin_cand.ctx][fin_n], fin_n - 1'b1, fin_cand.desc.len
  );
  assign new_b = h2[fin_cand.ctx];

  always_ff @(posedge clk) begin
    if (rst) begin
      op_valid <= 1'b0;
      op_spare_valid <= 1'b0;
    end else begin
      if (!op_valid || op_go) begin
        op_valid <= op_spare_valid || fin_take;
      end
      op_spare_valid <= op_valid && !op_go && (op_spare_valid || fin_take);
    end
  end

  // The spare register loads on every take behind a full operand, and is
  // only marked valid when the operand does not leave
  always_ff @(posedge clk) begin
    if (fin_take && op_valid) begin
      op_spare_info <= new_info;
      op_spare_a <= new_a;
      op_spare_b <= new_b;
    end
    if ((!op_valid || op_go) && (op_spare_valid || fin_take)) begin
      op_info <= op_spare_valid ? op_spare_info : new_info;
      op_a <= op_spare_valid ? op_spare_a : new_a;
      op_b <= op_spare_valid ? op_spare_b : new_b;
    end
  end

  assign mul_req = op_valid && !op_info.drop;
  assign mul_a = op_a;
  assign mul_b = op_b;
  assign fin_go = op_go;

  assign t0_re = fin_go;
  assign t0_raddr = op_info.fin.tmpl;

  always_ff @(posedge clk) begin
    if (rst) begin
      fp_valid <= '0;
    end else begin
      fp_valid <= {fp_valid[MulLatency-1:1], fin_go};
    end
  end

  always_ff @(posedge clk) begin
    fp_info <= {fp_info[MulLatency-1:1], op_info};
  end

  // Template part and the keystream of the patched blocks, ready before the product
  always_comb begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      fp_stream_next[k] = stream[fp_info[2].fin.ctx][fp_info[2].fin.desc.index[k]+1];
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
  assign slot_tmpl = fp_info[MulLatency].fin.tmpl;
  assign slot_ctx = fp_info[MulLatency].fin.ctx;
  assign slot_load = fp_info[MulLatency].fin.load;
  assign slot_drop = fp_info[MulLatency].drop;
  assign slot_waddr = {fp_info[MulLatency].fin.tmpl, ctx_slot[slot_ctx]};
  assign slot_wdata = '{
          rec: ctx_rec[slot_ctx],
          tag_base: res_product ^ fp_t0[MulLatency] ^ stream[slot_ctx][0],
          sum: fold_sum(fp_info[MulLatency].fin.sum),
          stream: fp_stream[MulLatency]
      };
endmodule
