// Template unit definitions

package mz_tmpl_pkg;
  import mz_pkg::*;

  localparam int unsigned RowBytes = 64;
  localparam int unsigned RowW = RowBytes * 8;
  localparam int unsigned RowsPerTmpl = MaxTmplBytes / RowBytes;
  localparam int unsigned RowSelW = $clog2(RowsPerTmpl);
  localparam int unsigned RowAddrW = $clog2(CfgTemplates * RowsPerTmpl);
  localparam int unsigned DescAddrW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1;
  localparam int unsigned SessAddrW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;
  localparam int unsigned LoadCountW = 8;
  localparam int unsigned PatchIdxW = $clog2(MaxPatches);
  localparam int unsigned BodyBlocks = MaxTmplBytes / 16;
  localparam int unsigned BlockIdxW = $clog2(BodyBlocks);

  // Widest field is an ASCII counter of 20 digits
  localparam int unsigned FieldBytes = 20;
  localparam int unsigned FieldW = FieldBytes * 8;
  localparam int unsigned BcdDigits = 20;
  localparam int unsigned BcdW = BcdDigits * 4;
  localparam int unsigned TodW = 48;

  // Fire context slots: one streaming, one being prepared
  localparam int unsigned FireSlots = 2;

  // Commits queued for the counter read-modify-write engine
  localparam int unsigned CommitDepth = 4;
  // Queued commits plus the one being written, plus two frames ahead
  localparam int unsigned CtrAddW = 3;

  typedef logic [PatchIdxW-1:0] patch_idx_t;
  typedef logic [MaxPatches-1:0] patch_mask_t;
  typedef logic [FieldW-1:0] field_t;
  typedef logic [BcdW-1:0] bcd_ctr_t;
  typedef logic [AppCtrW-1:0] bin_ctr_t;

  // Stored per template. The SUM8 entries only mean something on SUM8 slots.
  typedef struct packed {
    logic loaded;
    logic [LoadCountW-1:0] load_count;
    sid_t sid;
    logic [TmplLenW-1:0] len;
    logic [15:0] sum;
    ctr_mask_t ctr_mask;
    patch_mask_t patch_valid;
    patch_desc_t [MaxPatches-1:0] patch;
    logic [MaxPatches-1:0][7:0] sum8_base;
    patch_mask_t [MaxPatches-1:0] sum8_cover;
    patch_mask_t [MaxPatches-1:0] sum8_cut;
    logic [MaxPatches-1:0][4:0] cut_low;
    logic [MaxPatchedBlocks-1:0][BlockIdxW-1:0] block_index;
  } tmpl_desc_t;

  localparam int unsigned DescW = $bits(tmpl_desc_t);

  // One counter pair of a session as held in RAM
  typedef struct packed {
    bcd_ctr_t [AppCtrs-1:0] bcd;
    bin_ctr_t [AppCtrs-1:0] bin;
  } ctr_word_t;

  localparam int unsigned CtrWordW = $bits(ctr_word_t);

  // Prepare ID and the count of its requests, so that the results of a
  // replaced request are not written
  typedef struct packed {
    prep_id_t id;
    prep_round_t round;
  } prep_tag_t;

  // Patched field values of one fire, held while its payload streams
  typedef struct packed {
    logic [TmplLenW-1:0] len;
    patch_mask_t patch_valid;
    logic [MaxPatches-1:0][8:0] first;
    logic [MaxPatches-1:0][8:0] last;
    field_t [MaxPatches-1:0] value;
  } fire_slot_t;

  // Numbers of the first four set blocks of a mask, in ascending order. Each
  // block counts the set blocks below it on its own, so no count ripples.
  function automatic logic [MaxPatchedBlocks-1:0][BlockIdxW-1:0] block_rank(
      input logic [BodyBlocks-1:0] mask);
    logic [MaxPatchedBlocks-1:0][BlockIdxW-1:0] index;
    index = '0;
    for (int b = 0; b < BodyBlocks; b++) begin
      logic [BodyBlocks-1:0] below;
      logic [BlockIdxW:0] rank;
      below = mask & ((BodyBlocks'(1) << b) - BodyBlocks'(1));
      rank  = (BlockIdxW + 1)'($countones(below));
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        if (mask[b] && (rank == (BlockIdxW + 1)'(k))) begin
          index[k] = index[k] | BlockIdxW'(b);
        end
      end
    end
    return index;
  endfunction

  // Fold a wide sum into a ones'-complement 16-bit sum
  function automatic logic [15:0] fold16(input logic [23:0] wide);
    logic [16:0] once;
    once = {1'b0, wide[15:0]} + {9'd0, wide[23:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

  // Add a small amount to a 20-digit BCD number
  function automatic bcd_ctr_t bcd_add_small(input bcd_ctr_t value,
                                             input logic [CtrAddW-1:0] amount);
    bcd_ctr_t result;
    logic [4:0] low;
    logic carry;
    logic [BcdDigits-1:0] nine;
    low = {1'b0, value[3:0]} + {2'b0, amount};
    carry = (low > 5'd9);
    result[3:0] = carry ? 4'(low - 5'd10) : low[3:0];
    for (int digit = 0; digit < BcdDigits; digit++) begin
      nine[digit] = value[digit*4+:4] == 4'd9;
    end
    // A digit steps when every digit between it and the lowest is a nine.
    // Each such test is its own reduction, so no carry runs digit by digit.
    for (int digit = 1; digit < BcdDigits; digit++) begin
      logic [BcdDigits-1:0] below;
      below = BcdDigits'((64'(1) << digit) - 1) & ~BcdDigits'(1);
      if (carry && ((nine & below) == below)) begin
        result[digit*4+:4] = nine[digit] ? 4'd0 : value[digit*4+:4] + 4'd1;
      end else begin
        result[digit*4+:4] = value[digit*4+:4];
      end
    end
    return result;
  endfunction

  // Byte mask of the low width bytes of a field
  function automatic field_t width_mask(input logic [4:0] width);
    field_t mask;
    for (int b = 0; b < FieldBytes; b++) begin
      mask[b*8+:8] = (5'(b) < width) ? 8'hff : 8'h00;
    end
    return mask;
  endfunction

  // Byte value 0..255 as three ASCII decimal digits, most significant first.
  // The digits come from a constant table, which maps to a shallow mux where
  // a conversion by shifts would be deep.
  function automatic logic [255:0][23:0] ascii3_table();
    logic [255:0][23:0] table_q;
    for (int v = 0; v < 256; v++) begin
      table_q[v] = {4'h3, 4'(v / 100), 4'h3, 4'((v / 10) % 10), 4'h3, 4'(v % 10)};
    end
    return table_q;
  endfunction

  localparam logic [255:0][23:0] Ascii3Table = ascii3_table();

  function automatic logic [23:0] ascii3(input logic [7:0] value);
    return Ascii3Table[value];
  endfunction

endpackage
