// TMPL_LOAD checks, copy and sums

module mz_tmpl_load
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,

    // Command
    input logic start,
    input logic [CmdMaxWords-1:0][AxiDataW-1:0] words,
    input logic [3:0] nwords,
    input logic [CfgSessions-1:0] installed,
    input logic [CfgTemplates-1:0] tmpl_busy,
    output logic done,
    output status_e status,
    output logic [63:0] detail,

    // Binding of a successful load, valid with done
    output tmpl_t bind_tmpl,
    output sid_t bind_sid,
    output ctr_mask_t bind_ctr_mask,
    output logic [TmplLenW-1:0] bind_len,

    // Host transmit buffer
    mz_hbuf_rd_if.reader hbuf,

    // Template rows and descriptors
    output logic row_wr_req,
    output logic [RowAddrW-1:0] row_wr_addr,
    output logic [RowW-1:0] row_wr_data,
    input logic row_wr_gnt,
    output logic desc_req,
    output logic desc_we,
    output logic [DescAddrW-1:0] desc_addr,
    output tmpl_desc_t desc_wdata,
    output logic [MaxTmplBytes/16-1:0] desc_blocks,
    input logic desc_gnt,
    input tmpl_desc_t desc_rdata
);
  localparam int unsigned Blocks = MaxTmplBytes / 16;
  localparam int unsigned WordsPerRow = RowBytes / 16;
  localparam int unsigned TickFields = 6;
  localparam int unsigned HbufWordW = HbufAddrW - 4;

  typedef enum logic [3:0] {
    L_IDLE,
    L_CHECK,
    L_PAIRS,
    L_DECIDE,
    L_DESC_READ,
    L_DESC_WAIT,
    L_FETCH,
    L_FETCH_WAIT,
    L_WORD,
    L_SCAN,
    L_ROW_WRITE,
    L_DESC_WRITE
  } load_state_e;

  load_state_e state;

  // Command fields
  cmd_tmpl_load_t head;
  patch_desc_t [MaxPatches-1:0] patch;
  logic [MaxPatches-1:0][BlockIdxW:0] last_block;
  logic [3:0] nwords_q;
  patch_mask_t valid;

  // Check results
  logic [MaxPatches-1:0][8:0] field_end;
  patch_mask_t field_error;
  patch_mask_t is_sum8;
  logic [8:0] patched_bytes;
  logic [Blocks-1:0] touched;
  logic overlap;
  logic sum8_error;
  patch_mask_t [MaxPatches-1:0] covered;
  patch_mask_t [MaxPatches-1:0] cut;
  logic [MaxPatches-1:0][4:0] cut_low;
  logic [4:0] block_count;

  // Copy and sums
  logic [LoadCountW-1:0] load_count;
  logic [3:0] word_idx;
  logic [3:0] byte_idx;
  logic [AxiDataW-1:0] word_q;
  logic [RowW-1:0] row_q;
  logic [23:0] sum_acc;
  logic [15:0] sum_word;
  logic [MaxPatches-1:0][7:0] sum8_acc;
  logic [7:0] scan_pos;
  logic [7:0] scan_byte;
  logic scan_patched;
  logic scan_last_byte;
  logic scan_word_end;
  logic [3:0] last_word;

  // Fields that the load does not use
  logic unused_fields;
  assign unused_fields = ^{head.reserved, head.reserved_b, head.reserved_c, head.reserved_d,
                           head.reserved_e, head.tag, head.words, head.opcode, desc_rdata.loaded,
                           desc_rdata.sid, desc_rdata.len, desc_rdata.sum, desc_rdata.ctr_mask,
                           desc_rdata.patch_valid, desc_rdata.patch, desc_rdata.sum8_base,
                           desc_rdata.sum8_cover, desc_rdata.sum8_cut, desc_rdata.cut_low,
                           desc_rdata.block_index};

  assign last_word = 4'((head.len - TmplLenW'(1)) >> 4);
  assign scan_pos = {word_idx, byte_idx};
  assign scan_byte = word_q[byte_idx*8+:8];
  assign scan_last_byte = ({1'b0, scan_pos} == head.len - TmplLenW'(1));
  assign scan_word_end = (byte_idx == 4'd15) || scan_last_byte;

  always_comb begin
    scan_patched = 1'b0;
    for (int j = 0; j < MaxPatches; j++) begin
      if (valid[j] && ({1'b0, scan_pos} >= {1'b0, patch[j].offset}) &&
          ({1'b0, scan_pos} < field_end[j])) begin
        scan_patched = 1'b1;
      end
    end
  end

  always_comb begin
    block_count = '0;
    for (int b = 0; b < Blocks; b++) begin
      block_count = block_count + 5'(touched[b]);
    end
  end

  // Host buffer reads, one word at a time
  assign hbuf.req = (state == L_FETCH);
  assign hbuf.addr = HbufWordW'(head.hbuf_offset >> 4) + HbufWordW'(word_idx);

  assign row_wr_req = (state == L_ROW_WRITE);
  assign row_wr_addr = RowAddrW'({head.tmpl[DescAddrW-1:0], word_idx[3:2]});
  assign row_wr_data = row_q;

  assign desc_req = (state == L_DESC_READ) || (state == L_DESC_WRITE);
  assign desc_we = (state == L_DESC_WRITE);
  assign desc_addr = head.tmpl[DescAddrW-1:0];

  // Register each word as the buffer returns it and keep it a cycle later,
  // with bytes past the end cleared, because the read valid of the buffer
  // would otherwise enable every bit of the row. The body bytes take no
  // reset, which keeps the reset out of their paths.
  logic [AxiDataW-1:0] read_data;

  always_ff @(posedge clk) begin
    read_data <= hbuf.rdata;
  end

  always_ff @(posedge clk) begin
    if (state == L_WORD) begin
      logic [AxiDataW-1:0] masked;
      for (int b = 0; b < 16; b++) begin
        masked[b*8+:8] = ({1'b0, word_idx, 4'(b)} < head.len) ? read_data[b*8+:8] : 8'h00;
      end
      word_q <= masked;
      if (word_idx[1:0] == 2'd0) begin
        row_q <= '0;
      end
      row_q[word_idx[1:0]*AxiDataW+:AxiDataW] <= masked;
    end
  end

  // Descriptor of the new body. The patched block numbers are registered,
  // because they take a long priority chain and the patch list is steady long
  // before the descriptor is written.
  logic [MaxPatchedBlocks-1:0][BlockIdxW-1:0] block_index_q;
  logic [BodyBlocks-1:0] block_mask_q;
  always_ff @(posedge clk) begin
    for (int b = 0; b < BodyBlocks; b++) begin
      block_mask_q[b] <= 1'b0;
      for (int j = 0; j < MaxPatches; j++) begin
        if (valid[j] && (patch[j].width != '0) && (BlockIdxW'(b) >= patch[j].offset[7:4]) &&
            ((BlockIdxW + 1)'(b) <= last_block[j])) begin
          block_mask_q[b] <= 1'b1;
        end
      end
    end
    block_index_q <= block_rank(block_mask_q);
  end

  assign desc_blocks = block_mask_q;

  always_comb begin
    desc_wdata = '0;
    desc_wdata.block_index = block_index_q;
    desc_wdata.loaded = 1'b1;
    desc_wdata.load_count = load_count + LoadCountW'(1);
    desc_wdata.sid = head.sid;
    desc_wdata.len = head.len;
    desc_wdata.sum = fold16(sum_acc);
    desc_wdata.ctr_mask = bind_ctr_mask;
    desc_wdata.patch_valid = valid;
    for (int j = 0; j < MaxPatches; j++) begin
      if (valid[j]) begin
        desc_wdata.patch[j] = patch[j];
      end
      if (valid[j] && is_sum8[j]) begin
        desc_wdata.sum8_base[j]  = sum8_acc[j];
        desc_wdata.sum8_cover[j] = covered[j];
        desc_wdata.sum8_cut[j]   = cut[j];
      end
      if (valid[j]) begin
        desc_wdata.cut_low[j] = cut_low[j];
      end
    end
  end

  assign bind_tmpl = head.tmpl;
  assign bind_sid  = head.sid;
  assign bind_len  = head.len;

  always_comb begin
    bind_ctr_mask = '0;
    for (int j = 0; j < MaxPatches; j++) begin
      if (valid[j] && ((patch[j].kind == PATCH_BIN_CTR) || (patch[j].kind == PATCH_ASCII_CTR)) &&
          (patch[j].arg < 8'(AppCtrs))) begin
        bind_ctr_mask[patch[j].arg[$clog2(AppCtrs)-1:0]] = 1'b1;
      end
    end
  end

  // Add each scanned byte a cycle later, from a register. The body sum takes
  // no reset, so that the reset stays out of its adder.
  always_ff @(posedge clk) begin
    sum_word <= '0;
    if ((state == L_SCAN) && !scan_patched) begin
      sum_word <= scan_pos[0] ? {8'h00, scan_byte} : {scan_byte, 8'h00};
    end
    if (state == L_DESC_WAIT) begin
      sum_acc <= '0;
    end else begin
      sum_acc <= sum_acc + 24'(sum_word);
    end
  end

  // Sequence one load. The reset comes last and takes the control state
  // alone, so that it gates no data register.
  always_ff @(posedge clk) begin
    done <= 1'b0;
    case (state)
      L_IDLE: begin
        if (start) begin
          head <= cmd_tmpl_load_t'(words[0]);
          for (int j = 0; j < MaxPatches; j++) begin
            patch_desc_t word_patch;
            word_patch = patch_desc_t'(words[1+j/4][32*(j%4)+:$bits(patch_desc_t)]);
            patch[j] <= word_patch;
            last_block[j] <= (BlockIdxW + 1)'((9'(word_patch.offset) + 9'(word_patch.width) - 9'd1) >> 4);
          end
          nwords_q <= nwords;
          state <= L_CHECK;
        end
      end

      // Per-field checks
      L_CHECK: begin
        patched_bytes <= '0;
        touched <= '0;
        for (int j = 0; j < MaxPatches; j++) begin
          valid[j] <= (4'(j) < head.npatch);
          field_end[j] <= {1'b0, patch[j].offset} + 9'(patch[j].width);
          is_sum8[j] <= (patch[j].kind == PATCH_SUM8);
          case (patch[j].kind)
            PATCH_BIN_CTR:
            field_error[j] <= (patch[j].width == 5'd0) || (patch[j].width > 5'd8) ||
                (patch[j].arg >= 8'(AppCtrs));
            PATCH_ASCII_CTR:
            field_error[j] <= (patch[j].width == 5'd0) || (patch[j].width > 5'd20) ||
                (patch[j].arg >= 8'(AppCtrs));
            PATCH_BCD_TIME: field_error[j] <= (patch[j].width != 5'd6);
            PATCH_SUM8:
            field_error[j] <= (patch[j].width != 5'd3) || (patch[j].arg >= patch[j].offset);
            PATCH_TICK_BIN:
            field_error[j] <= (patch[j].width == 5'd0) || (patch[j].width > 5'd8) ||
                (patch[j].arg >= 8'(TickFields));
            default: field_error[j] <= 1'b1;
          endcase
          if (4'(j) < head.npatch) begin
            if ({1'b0, patch[j].offset} + 9'(patch[j].width) > head.len) begin
              field_error[j] <= 1'b1;
            end
          end
        end
        // Accumulate sizes over the listed fields
        begin
          logic [8:0] bytes;
          logic [Blocks-1:0] blocks;
          bytes  = '0;
          blocks = '0;
          for (int j = 0; j < MaxPatches; j++) begin
            if ((4'(j) < head.npatch) && (patch[j].width != 5'd0)) begin
              bytes = bytes + 9'(patch[j].width);
              for (int b = 0; b < Blocks; b++) begin
                if ((4'(b) >= patch[j].offset[7:4]) && (5'(b) <= last_block[j])) begin
                  blocks[b] = 1'b1;
                end
              end
            end
          end
          patched_bytes <= bytes;
          touched <= blocks;
        end
        state <= L_PAIRS;
      end

      // Overlaps and SUM8 ranges
      L_PAIRS: begin
        logic any_overlap;
        logic any_sum8_error;
        any_overlap = 1'b0;
        any_sum8_error = 1'b0;
        for (int j = 0; j < MaxPatches; j++) begin
          for (int k = j + 1; k < MaxPatches; k++) begin
            if (valid[j] && valid[k] && ({1'b0, patch[j].offset} < field_end[k]) &&
                ({1'b0, patch[k].offset} < field_end[j])) begin
              any_overlap = 1'b1;
            end
          end
        end
        for (int j = 0; j < MaxPatches; j++) begin
          logic cut_seen;
          cut_seen = 1'b0;
          cut_low[j] <= '0;
          for (int i = 0; i < MaxPatches; i++) begin
            covered[i][j] <= 1'b0;
            cut[i][j] <= 1'b0;
            if (valid[i] && is_sum8[i] && valid[j] && (j != i)) begin
              logic in_range;
              logic touches;
              in_range = (patch[j].offset >= patch[i].arg) &&
                  (field_end[j] <= {1'b0, patch[i].offset});
              touches = (patch[j].offset < patch[i].offset) &&
                  (field_end[j] > {1'b0, patch[i].arg});
              // A SUM8 inside another range, or a field cut by two range
              // starts, would need a second pass at fire time
              if (touches && (is_sum8[j] || (!in_range && cut_seen))) begin
                any_sum8_error = 1'b1;
              end
              if (touches && !is_sum8[j] && !in_range) begin
                cut_seen = 1'b1;
                cut_low[j] <= 5'(field_end[j] - {1'b0, patch[i].arg});
              end
              covered[i][j] <= touches && in_range && !is_sum8[j];
              cut[i][j] <= touches && !in_range && !is_sum8[j];
            end
          end
        end
        overlap <= any_overlap;
        sum8_error <= any_sum8_error;
        state <= L_DECIDE;
      end

      // Statuses in the order the specification lists them
      L_DECIDE: begin
        logic [4:0] words_needed;
        logic [HbufAddrW:0] body_end;
        words_needed = 5'd1 + 5'((head.npatch + 4'd3) >> 2);
        body_end = {1'b0, head.hbuf_offset} + (HbufAddrW + 1)'(head.len);
        state  <= L_IDLE;
        done   <= 1'b1;
        detail <= '0;
        if (({1'b0, head.tmpl} >= (TmplW + 1)'(CfgTemplates)) ||
            ({1'b0, head.sid} >= (SidW + 1)'(CfgSessions)) || (head.hbuf_offset[3:0] != 4'd0) ||
            (body_end > (HbufAddrW + 1)'(CfgHostBufBytes)) || ((field_error & valid) != '0) ||
            overlap || sum8_error) begin
          status <= ST_BAD_FIELD;
        end else if ((head.len == '0) || (head.len > TmplLenW'(MaxTmplBytes)) ||
                     (5'(nwords_q) != words_needed)) begin
          status <= ST_BAD_LENGTH;
        end else if ((head.npatch > 4'(MaxPatches)) || (patched_bytes > 9'(MaxPatchedBytes)) ||
                     (block_count > 5'(MaxPatchedBlocks))) begin
          status <= ST_PATCH_LIMIT;
        end else if (!installed[head.sid[SessAddrW-1:0]]) begin
          status <= ST_NO_SESSION;
        end else if (tmpl_busy[head.tmpl[DescAddrW-1:0]]) begin
          status <= ST_TMPL_IN_USE;
        end else begin
          done  <= 1'b0;
          state <= L_DESC_READ;
        end
      end

      // Old load count
      L_DESC_READ: begin
        if (desc_gnt) begin
          state <= L_DESC_WAIT;
        end
      end

      L_DESC_WAIT: begin
        load_count <= desc_rdata.load_count;
        word_idx <= '0;
        sum8_acc <= '0;
        state <= L_FETCH;
      end

      L_FETCH: begin
        if (hbuf.gnt) begin
          state <= L_FETCH_WAIT;
        end
      end

      L_FETCH_WAIT: begin
        if (hbuf.rvalid) begin
          state <= L_WORD;
        end
      end

      // Keep the word, with bytes past the end cleared
      L_WORD: begin
        byte_idx <= '0;
        state <= L_SCAN;
      end

      // Sums over the bytes that no field covers
      L_SCAN: begin
        if (!scan_patched) begin
          for (int i = 0; i < MaxPatches; i++) begin
            if (valid[i] && is_sum8[i] && (scan_pos >= patch[i].arg) &&
                (scan_pos < patch[i].offset)) begin
              sum8_acc[i] <= sum8_acc[i] + scan_byte;
            end
          end
        end
        byte_idx <= byte_idx + 4'd1;
        if (scan_word_end) begin
          if ((word_idx[1:0] == 2'(WordsPerRow - 1)) || (word_idx == last_word)) begin
            state <= L_ROW_WRITE;
          end else begin
            word_idx <= word_idx + 4'd1;
            state <= L_FETCH;
          end
        end
      end

      L_ROW_WRITE: begin
        if (row_wr_gnt) begin
          if (word_idx == last_word) begin
            state <= L_DESC_WRITE;
          end else begin
            word_idx <= word_idx + 4'd1;
            state <= L_FETCH;
          end
        end
      end

      L_DESC_WRITE: begin
        if (desc_gnt) begin
          done   <= 1'b1;
          status <= ST_OK;
          detail <= '0;
          state  <= L_IDLE;
        end
      end

      default: state <= L_IDLE;
    endcase

    if (rst) begin
      state <= L_IDLE;
      done  <= 1'b0;
    end
  end
endmodule
