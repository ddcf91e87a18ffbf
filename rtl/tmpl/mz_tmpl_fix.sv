// Patched blocks of TLS fires for the GHASH correction

module mz_tmpl_fix
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,

    // Request, one cycle ahead of its slot allocation
    input logic req_accept,
    input logic req_tls,
    input rec_t req_rec,
    input job_id_t req_id,
    input logic req_alt,

    // Slot allocation with the template descriptor
    input logic alloc_valid,
    input logic [FireSlots-1:0] alloc_slot,
    input tmpl_t alloc_tmpl,
    input tmpl_desc_t alloc_desc,

    // Template rows as the payload stream reads them
    input logic row_valid,
    input logic [FireSlots-1:0] row_slot,
    input logic [RowSelW-1:0] row_index,
    input logic [RowW-1:0] row_data,

    // Final field values
    input logic fill_valid,
    input logic [FireSlots-1:0] fill_slot,
    input fire_slot_t fill_data,

    // Flushed fires send nothing
    input logic [FireSlots-1:0] dropping,

    mz_gh_fix_if.src gh_fix,
    output logic fix_taken,
    output job_id_t fix_id
);
  localparam int unsigned BodyBlocks = MaxTmplBytes / 16;
  localparam int unsigned BlkW = $clog2(BodyBlocks);
  localparam int unsigned RankW = $clog2(MaxPatchedBlocks + 1);
  localparam int unsigned BlocksPerRow = RowBytes / 16;
  localparam int unsigned FieldPad = 32;

  // Request fields held for the allocation that follows
  logic req_tls_q;
  rec_t req_rec_q;
  job_id_t req_id_q;
  logic req_alt_q;

  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_tls_q <= req_tls;
      req_rec_q <= req_rec;
      req_id_q  <= req_id;
      req_alt_q <= req_alt;
    end
  end

  // Patched blocks of a descriptor, in ascending order
  logic [BodyBlocks-1:0] alloc_mask;
  logic [MaxPatchedBlocks-1:0][BlkW-1:0] alloc_index;
  logic [RankW-1:0] alloc_count;
  logic [RowsPerTmpl-1:0] alloc_rows;

  always_comb begin
    alloc_mask  = patched_blocks(alloc_desc);
    alloc_index = '0;
    alloc_count = '0;
    alloc_rows  = '0;
    for (int b = 0; b < BodyBlocks; b++) begin
      if (alloc_mask[b] && (alloc_count < RankW'(MaxPatchedBlocks))) begin
        alloc_index[alloc_count[RankW-2:0]] = BlkW'(b);
        alloc_count = alloc_count + 1'b1;
        alloc_rows[b/BlocksPerRow] = 1'b1;
      end
    end
  end

  // Per-slot state
  logic [FireSlots-1:0] pend;
  logic [FireSlots-1:0] filled;
  logic [FireSlots-1:0][RowsPerTmpl-1:0] rows_left;
  logic [FireSlots-1:0][MaxPatchedBlocks-1:0][BlkW-1:0] index;
  logic [FireSlots-1:0][MaxPatchedBlocks-1:0][127:0] blocks;
  tmpl_t slot_tmpl[FireSlots];
  rec_t slot_rec[FireSlots];
  job_id_t slot_id[FireSlots];
  logic [FireSlots-1:0] slot_alt;
  fire_slot_t slot_fields[FireSlots];
  logic [FireSlots-1:0][MaxPatchedBlocks-1:0][15:0][MaxPatches-1:0] slot_hit;
  logic oldest;
  logic [FireSlots-1:0] start;
  logic [FireSlots-1:0] cancel;

  always_ff @(posedge clk) begin
    if (rst) begin
      pend   <= '0;
      filled <= '0;
      oldest <= 1'b0;
    end else begin
      for (int s = 0; s < FireSlots; s++) begin
        if (alloc_valid && alloc_slot[s]) begin
          pend[s]   <= req_tls_q;
          filled[s] <= 1'b0;
        end else begin
          if (start[s] || cancel[s]) begin
            pend[s] <= 1'b0;
          end
          if (fill_valid && fill_slot[s]) begin
            filled[s] <= 1'b1;
          end
        end
      end
      // The two fire slots leave in allocation order
      if (alloc_valid && req_tls_q && !(pend[!alloc_slot[1]] && !start[!alloc_slot[1]] &&
                                         !cancel[!alloc_slot[1]])) begin
        oldest <= alloc_slot[1];
      end else if (start[oldest] || cancel[oldest]) begin
        oldest <= !oldest;
      end
    end
  end

  // Capture the patched blocks of each row as it passes
  always_ff @(posedge clk) begin
    for (int s = 0; s < FireSlots; s++) begin
      if (alloc_valid && alloc_slot[s]) begin
        rows_left[s] <= alloc_rows;
        index[s] <= alloc_index;
        slot_tmpl[s] <= alloc_tmpl;
        slot_rec[s] <= req_rec_q;
        slot_id[s] <= req_id_q;
        slot_alt[s] <= req_alt_q;
      end else if (row_valid && row_slot[s]) begin
        rows_left[s][row_index] <= 1'b0;
        for (int k = 0; k < MaxPatchedBlocks; k++) begin
          if (index[s][k][BlkW-1:BlkW-RowSelW] == row_index) begin
            blocks[s][k] <= row_data[index[s][k][1:0]*128+:128];
          end
        end
      end
      // Find which field covers each byte as soon as the values are known
      if (fill_valid && fill_slot[s]) begin
        slot_fields[s] <= fill_data;
        for (int k = 0; k < MaxPatchedBlocks; k++) begin
          for (int q = 0; q < 16; q++) begin
            logic [8:0] pos;
            pos = 9'({index[s][k], 4'(q)});
            for (int j = 0; j < MaxPatches; j++) begin
              slot_hit[s][k][q][j] <= fill_data.patch_valid[j] && (pos >= fill_data.first[j]) &&
                  (pos <= fill_data.last[j]);
            end
          end
        end
      end
    end
  end

  // Oldest TLS fire whose rows and fields are in goes on, one at a time
  always_comb begin
    for (int s = 0; s < FireSlots; s++) begin
      cancel[s] = pend[s] && dropping[s];
      start[s] = pend[s] && !dropping[s] && filled[s] && (rows_left[s] == '0) &&
          (oldest == 1'(s)) && !gh_fix.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      gh_fix.valid <= 1'b0;
    end else if (|start) begin
      gh_fix.valid <= 1'b1;
    end else if (gh_fix.ready) begin
      gh_fix.valid <= 1'b0;
    end
  end

  // Field bytes over the template bytes
  always_ff @(posedge clk) begin
    if (|start) begin
      gh_fix.id   <= slot_id[oldest];
      gh_fix.alt  <= slot_alt[oldest];
      gh_fix.tmpl <= slot_tmpl[oldest];
      gh_fix.rec  <= slot_rec[oldest];
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        for (int q = 0; q < 16; q++) begin
          logic [7:0] value;
          value = blocks[oldest][k][8*q+:8];
          for (int j = 0; j < MaxPatches; j++) begin
            logic [4:0] offset;
            logic [FieldPad*8-1:0] padded;
            offset = 5'(slot_fields[oldest].last[j] - 9'({index[oldest][k], 4'(q)}));
            padded = (FieldPad * 8)'(slot_fields[oldest].value[j]);
            if (slot_hit[oldest][k][q][j]) begin
              value = padded[offset*8+:8];
            end
          end
          gh_fix.blocks[k][8*q+:8] <= value;
        end
      end
    end
  end

  assign fix_taken = gh_fix.valid && gh_fix.ready;
  assign fix_id = gh_fix.id;
endmodule
