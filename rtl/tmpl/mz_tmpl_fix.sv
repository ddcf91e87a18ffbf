// Patched blocks of TLS fires for the GHASH correction

module mz_tmpl_fix
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,

    // Request, taken with the payload request
    input logic req_accept,
    input logic req_tls,
    input tmpl_t req_tmpl,
    input rec_t req_rec,
    input job_id_t req_id,
    input logic req_alt,

    // Descriptor read of the request, one cycle later
    input tmpl_desc_t desc_rdata,

    // Field values and SUM8 values three cycles after the request
    input field_t [MaxPatches-1:0] early_value,
    input logic [MaxPatches-1:0][23:0] sum8_value,

    // Template load: patch list, row writes and the closing descriptor write
    input tmpl_desc_t load_desc,
    input logic load_row_write,
    input logic [RowSelW-1:0] load_row,
    input logic [RowW-1:0] load_row_data,
    input logic load_desc_write,
    input logic [DescAddrW-1:0] load_desc_addr,

    mz_gh_fix_if.src gh_fix
);
  localparam int unsigned BlkW = BlockIdxW;
  localparam int unsigned BlockBytes = MaxPatchedBlocks * 16;
  localparam int unsigned PatchW = $clog2(MaxPatches);
  localparam int unsigned OffsetW = $clog2(FieldBytes);
  localparam int unsigned Sum8Digits = 3;
  localparam int unsigned BlocksW = MaxPatchedBlocks * 128;

  // Capture the template bytes of the patched blocks as the load writes them
  logic [BlocksW-1:0] load_blocks;
  logic store_pending;
  logic [DescAddrW-1:0] store_addr;
  logic [BlocksW-1:0] store_data;
  logic store_write;
  logic read_now;

  always_ff @(posedge clk) begin
    if (load_row_write) begin
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        if (load_desc.block_index[k][BlkW-1:2] == load_row) begin
          load_blocks[k*128+:128] <= load_row_data[load_desc.block_index[k][1:0]*128+:128];
        end
      end
    end
  end

  // Write the blocks in a cycle without a fire read, at most one cycle late
  assign read_now = req_accept && req_tls;
  assign store_write = store_pending && !read_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      store_pending <= 1'b0;
    end else if (load_desc_write) begin
      store_pending <= 1'b1;
    end else if (store_write) begin
      store_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_desc_write) begin
      store_addr <= load_desc_addr;
      store_data <= load_blocks;
    end
  end

  logic [BlocksW-1:0] stored_blocks;

  mz_ram_sp #(
      .Depth(CfgTemplates),
      .Width(BlocksW)
  ) u_blocks (
      .clk(clk),
      .en(read_now || store_write),
      .we(store_write),
      .addr(read_now ? req_tmpl[DescAddrW-1:0] : store_addr),
      .wdata(store_data),
      .rdata(stored_blocks)
  );

  // Stage 1: request held, correction opened on the GHASH unit
  logic f1_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      gh_fix.id   <= req_id;
      gh_fix.alt  <= req_alt;
      gh_fix.tmpl <= req_tmpl;
      gh_fix.rec  <= req_rec;
    end
  end

  assign gh_fix.valid = f1_valid;

  // The GHASH unit takes every other cycle, and a TLS request holds the next one off
  logic unused_ready;
  assign unused_ready = gh_fix.ready;

  // Stage 2: patch list held, then the field byte under each block byte
  typedef struct packed {
    logic [MaxPatches-1:0] valid;
    logic [MaxPatches-1:0] sum8;
    logic [MaxPatches-1:0][8:0] first;
    logic [MaxPatches-1:0][8:0] last;
    logic [MaxPatchedBlocks-1:0][BlkW-1:0] index;
  } fire_list_t;

  fire_list_t f2_list;
  logic [BlocksW-1:0] f2_blocks;
  logic [BlockBytes-1:0] f2_hit;
  logic [BlockBytes-1:0] f2_sum8;
  logic [BlockBytes-1:0][PatchW-1:0] f2_field;
  logic [BlockBytes-1:0][OffsetW-1:0] f2_offset;

  always_ff @(posedge clk) begin
    for (int j = 0; j < MaxPatches; j++) begin
      f2_list.valid[j] <= desc_rdata.patch_valid[j] && (desc_rdata.patch[j].width != '0);
      f2_list.sum8[j]  <= (desc_rdata.patch[j].kind == PATCH_SUM8);
      f2_list.first[j] <= {1'b0, desc_rdata.patch[j].offset};
      f2_list.last[j]  <= {1'b0, desc_rdata.patch[j].offset} + 9'(desc_rdata.patch[j].width) - 9'd1;
    end
    f2_list.index <= desc_rdata.block_index;
    f2_blocks <= stored_blocks;
  end

  always_comb begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      for (int q = 0; q < 16; q++) begin
        logic [8:0] pos;
        logic [8:0] last;
        pos = 9'({f2_list.index[k], 4'(q)});
        f2_hit[k*16+q] = 1'b0;
        f2_sum8[k*16+q] = 1'b0;
        f2_field[k*16+q] = '0;
        f2_offset[k*16+q] = '0;
        for (int j = 0; j < MaxPatches; j++) begin
          last = f2_list.last[j];
          if (f2_list.valid[j] && (pos >= f2_list.first[j]) && (pos <= last)) begin
            f2_hit[k*16+q] = 1'b1;
            f2_sum8[k*16+q] = f2_list.sum8[j];
            f2_field[k*16+q] = PatchW'(j);
            f2_offset[k*16+q] = OffsetW'(last - pos);
          end
        end
      end
    end
  end

  logic [BlocksW-1:0] f3_blocks;
  logic [BlockBytes-1:0] f3_plain;
  logic [BlockBytes-1:0][MaxPatches-1:0] f3_sum8_hot;
  logic [BlockBytes-1:0][MaxPatches-1:0] f3_early_hot;
  logic [BlockBytes-1:0][OffsetW-1:0] f3_offset;
  logic [BlockBytes-1:0][FieldBytes-1:0] f3_offset_hot;

  // Hold the field of each block byte one-hot, and decode its byte in the
  // field from a register, so that the field values and the SUM8 digits,
  // which arrive late, pass only an AND-OR to the blocks. A binary byte
  // number would drive every level of a 160-way select.
  always_ff @(posedge clk) begin
    f3_blocks <= f2_blocks;
    for (int i = 0; i < BlockBytes; i++) begin
      f3_plain[i] <= !f2_hit[i];
      f3_sum8_hot[i] <= '0;
      f3_early_hot[i] <= '0;
      if (f2_hit[i] && f2_sum8[i]) begin
        f3_sum8_hot[i][f2_field[i]] <= 1'b1;
      end
      if (f2_hit[i] && !f2_sum8[i]) begin
        f3_early_hot[i][f2_field[i]] <= 1'b1;
      end
      f3_offset[i] <= f2_offset[i];
    end
  end

  always_comb begin
    for (int i = 0; i < BlockBytes; i++) begin
      for (int o = 0; o < FieldBytes; o++) begin
        f3_offset_hot[i][o] = f3_offset[i] == OffsetW'(o);
      end
    end
  end

  // Stage 3: every field in place, blocks out to the GHASH unit
  logic [MaxPatches*FieldBytes-1:0][7:0] early_bytes;
  logic [MaxPatches-1:0][Sum8Digits-1:0][7:0] sum8_bytes;

  always_comb begin
    for (int j = 0; j < MaxPatches; j++) begin
      for (int b = 0; b < FieldBytes; b++) begin
        early_bytes[j*FieldBytes+b] = early_value[j][b*8+:8];
      end
      sum8_bytes[j] = sum8_value[j];
    end
  end

  // Merge the three sources of each byte by OR reductions, so that no chain
  // of ORs follows the SUM8 digits
  always_ff @(posedge clk) begin
    for (int i = 0; i < BlockBytes; i++) begin
      logic [7:0] merged;
      for (int b = 0; b < 8; b++) begin
        logic [MaxPatches*Sum8Digits-1:0] digit_bits;
        logic [MaxPatches*FieldBytes-1:0] early_bits;
        for (int j = 0; j < MaxPatches; j++) begin
          for (int d = 0; d < Sum8Digits; d++) begin
            digit_bits[j*Sum8Digits+d] = f3_sum8_hot[i][j] && f3_offset_hot[i][d] &&
                sum8_bytes[j][d][b];
          end
          for (int o = 0; o < FieldBytes; o++) begin
            early_bits[j*FieldBytes+o] = f3_early_hot[i][j] && f3_offset_hot[i][o] &&
                early_bytes[j*FieldBytes+o][b];
          end
        end
        merged[b] = (|digit_bits) || (|early_bits) || (f3_plain[i] && f3_blocks[i*8+b]);
      end
      gh_fix.blocks[i/16][(i%16)*8+:8] <= merged;
    end
  end

  // Only the patch list of the descriptor is used
  logic unused_inputs;
  assign unused_inputs = ^desc_rdata;
endmodule
