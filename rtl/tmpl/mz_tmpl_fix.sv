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

    // Field values two cycles after the request, SUM8 values a cycle later
    input field_t [MaxPatches-1:0] early_value,
    input field_t [MaxPatches-1:0] final_value,

    // Template load: patch list, row writes and the closing descriptor write
    input tmpl_desc_t load_desc,
    input logic load_row_write,
    input logic [RowSelW-1:0] load_row,
    input logic [RowW-1:0] load_row_data,
    input logic load_desc_write,
    input logic [DescAddrW-1:0] load_desc_addr,

    mz_gh_fix_if.src gh_fix,
    output logic fix_taken,
    output job_id_t fix_id
);
  localparam int unsigned BodyBlocks = MaxTmplBytes / 16;
  localparam int unsigned BlkW = $clog2(BodyBlocks);
  localparam int unsigned RankW = $clog2(MaxPatchedBlocks + 1);
  localparam int unsigned BlockBytes = MaxPatchedBlocks * 16;
  localparam int unsigned PatchW = $clog2(MaxPatches);
  // Field bytes padded to a power of two, so a byte is found by field and offset
  localparam int unsigned FieldPad = 32;
  localparam int unsigned OffsetW = $clog2(FieldPad);
  localparam int unsigned BlocksW = MaxPatchedBlocks * 128;

  // Patched block numbers of a descriptor, in ascending order
  function automatic logic [MaxPatchedBlocks-1:0][BlkW-1:0] block_index(input tmpl_desc_t desc);
    logic [BodyBlocks-1:0] mask;
    logic [MaxPatchedBlocks-1:0][BlkW-1:0] index;
    logic [RankW-1:0] count;
    mask  = patched_blocks(desc);
    index = '0;
    count = '0;
    for (int b = 0; b < BodyBlocks; b++) begin
      if (mask[b] && (count < RankW'(MaxPatchedBlocks))) begin
        index[count[RankW-2:0]] = BlkW'(b);
        count = count + 1'b1;
      end
    end
    return index;
  endfunction

  // Capture the template bytes of the patched blocks as the load writes them
  logic [MaxPatchedBlocks-1:0][BlkW-1:0] load_index;
  logic [BlocksW-1:0] load_blocks;
  logic store_pending;
  logic [DescAddrW-1:0] store_addr;
  logic [BlocksW-1:0] store_data;
  logic store_write;
  logic read_now;

  assign load_index = block_index(load_desc);

  always_ff @(posedge clk) begin
    if (load_row_write) begin
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        if (load_index[k][BlkW-1:2] == load_row) begin
          load_blocks[k*128+:128] <= load_row_data[load_index[k][1:0]*128+:128];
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
  assign fix_taken = f1_valid && gh_fix.ready;
  assign fix_id = gh_fix.id;

  // Find the field byte under each block byte
  logic [MaxPatchedBlocks-1:0][BlkW-1:0] fire_index;
  logic [BlockBytes-1:0] f1_hit;
  logic [BlockBytes-1:0] f1_sum8;
  logic [BlockBytes-1:0][PatchW-1:0] f1_field;
  logic [BlockBytes-1:0][OffsetW-1:0] f1_offset;

  assign fire_index = block_index(desc_rdata);

  always_comb begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      for (int q = 0; q < 16; q++) begin
        logic [8:0] pos;
        logic [8:0] last;
        pos = 9'({fire_index[k], 4'(q)});
        f1_hit[k*16+q] = 1'b0;
        f1_sum8[k*16+q] = 1'b0;
        f1_field[k*16+q] = '0;
        f1_offset[k*16+q] = '0;
        for (int j = 0; j < MaxPatches; j++) begin
          last = {1'b0, desc_rdata.patch[j].offset} + 9'(desc_rdata.patch[j].width) - 9'd1;
          if (desc_rdata.patch_valid[j] && (desc_rdata.patch[j].width != '0) &&
              (pos >= {1'b0, desc_rdata.patch[j].offset}) && (pos <= last)) begin
            f1_hit[k*16+q] = 1'b1;
            f1_sum8[k*16+q] = (desc_rdata.patch[j].kind == PATCH_SUM8);
            f1_field[k*16+q] = PatchW'(j);
            f1_offset[k*16+q] = OffsetW'(last - pos);
          end
        end
      end
    end
  end

  // Stage 2: template bytes with every field but SUM8 in place
  logic [BlocksW-1:0] f2_blocks;
  logic [BlockBytes-1:0] f2_hit;
  logic [BlockBytes-1:0] f2_sum8;
  logic [BlockBytes-1:0][PatchW-1:0] f2_field;
  logic [BlockBytes-1:0][OffsetW-1:0] f2_offset;

  always_ff @(posedge clk) begin
    f2_blocks <= stored_blocks;
    f2_hit <= f1_hit;
    f2_sum8 <= f1_sum8;
    f2_field <= f1_field;
    f2_offset <= f1_offset;
  end

  logic [MaxPatches-1:0][FieldPad-1:0][7:0] early_bytes;
  logic [BlocksW-1:0] f3_blocks;
  logic [BlockBytes-1:0] f3_sum8;
  logic [BlockBytes-1:0][PatchW-1:0] f3_field;
  logic [BlockBytes-1:0][1:0] f3_digit;

  always_comb begin
    for (int j = 0; j < MaxPatches; j++) begin
      early_bytes[j] = (FieldPad * 8)'(early_value[j]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BlockBytes; i++) begin
      if (f2_hit[i] && !f2_sum8[i]) begin
        f3_blocks[i*8+:8] <= early_bytes[f2_field[i]][f2_offset[i]];
      end else begin
        f3_blocks[i*8+:8] <= f2_blocks[i*8+:8];
      end
      f3_sum8[i]  <= f2_hit[i] && f2_sum8[i];
      f3_field[i] <= f2_field[i];
      f3_digit[i] <= f2_offset[i][1:0];
    end
  end

  // Stage 3: SUM8 digits in place, blocks out to the GHASH unit
  always_ff @(posedge clk) begin
    for (int i = 0; i < BlockBytes; i++) begin
      if (f3_sum8[i]) begin
        gh_fix.blocks[i/16][(i%16)*8+:8] <= final_value[f3_field[i]][f3_digit[i]*8+:8];
      end else begin
        gh_fix.blocks[i/16][(i%16)*8+:8] <= f3_blocks[i*8+:8];
      end
    end
  end
endmodule
