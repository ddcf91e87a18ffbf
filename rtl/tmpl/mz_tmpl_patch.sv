// Fire-time field values and payload sum

module mz_tmpl_patch
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,

    // Request
    input logic req_valid,
    output logic req_ready,
    input tmpl_t req_tmpl,
    input sid_t req_sid,
    input tick_t req_tick,
    input ctr_ahead_t req_ctr_ahead,
    input logic req_tls,
    input prep_tag_t req_tag,

    // Time of day, and whether the next cycle's is good
    input logic tod_ok,
    input logic [TodW-1:0] tod_bcd,

    // Counter and descriptor reads
    output logic ctr_rd_en,
    output sid_t ctr_rd_sid,
    input ctr_word_t ctr_rd_word,
    input logic [AppCtrs-1:0][CtrAddW-1:0] ctr_rd_pend,
    input logic ctr_busy,
    output logic desc_rd_en,
    output logic [DescAddrW-1:0] desc_rd_addr,
    input tmpl_desc_t desc_rdata,

    // Payload facts, a one-cycle pulse for each request in order
    output logic info_valid,
    output prep_tag_t info_tag,
    output logic [TmplLenW-1:0] info_len,
    output logic [15:0] info_sum,
    output ctr_mask_t info_ctr_mask,
    output logic [TodW-1:0] info_tod_bcd,

    // Field values of the request
    output logic fill_valid,
    output prep_tag_t fill_tag,
    output fire_slot_t fill_data,

    // Field values before SUM8 and the SUM8 digits of every field, in step
    // with fill_data, for the TLS correction
    output field_t [MaxPatches-1:0] early_value,
    output logic [MaxPatches-1:0][23:0] sum8_value
);
  localparam int unsigned CtrIdxW = (AppCtrs > 1) ? $clog2(AppCtrs) : 1;
  localparam int unsigned Sum8Words = 2 * MaxPatches;
  localparam int unsigned ByteTreeIn = 32;

  logic accept;

  // Stage registers
  logic s1_valid;
  prep_tag_t s1_tag;
  tick_t s1_tick;
  ctr_ahead_t s1_ahead;
  logic [TodW-1:0] s1_tod;

  logic s2_valid;
  prep_tag_t s2_tag;
  tmpl_desc_t s2_desc;
  logic [MaxPatches-1:0][FieldBytes-1:0] s2_cut_mask;
  logic [MaxPatches-1:0] s2_high_even;
  field_t [MaxPatches-1:0] s2_value;
  logic [TodW-1:0] s2_tod;

  logic s3_valid;
  prep_tag_t s3_tag;
  tmpl_desc_t s3_desc;
  field_t [MaxPatches-1:0] s3_value;
  logic [MaxPatches-1:0][MaxPatches/2-1:0][7:0] s3_part;
  logic [MaxPatches-1:0][11:0] s3_high_bytes;
  logic [MaxPatches-1:0][11:0] s3_low_bytes;
  logic [TodW-1:0] s3_tod;

  logic s4_valid;
  logic [TmplLenW-1:0] s4_len;
  ctr_mask_t s4_ctr_mask;
  logic [14:0] s4_high_sum;
  logic [16:0] s4_low_sum;
  logic [Sum8Words-1:0][15:0] s4_sum8_words;
  logic [TodW-1:0] s4_tod;
  prep_tag_t s4_tag;

  logic s5_valid;
  logic [TmplLenW-1:0] s5_len;
  ctr_mask_t s5_ctr_mask;
  logic [23:0] s5_sum;
  logic [TodW-1:0] s5_tod;
  prep_tag_t s5_tag;

  // Accept while the time of day is known. A TLS request holds the next cycle
  // off, because its GHASH correction takes every other cycle.
  assign accept = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= init_done && !ctr_busy && tod_ok && !(accept && req_tls);
    end
  end

  assign ctr_rd_en = accept;
  assign ctr_rd_sid = req_sid;
  assign desc_rd_en = accept;
  assign desc_rd_addr = req_tmpl[DescAddrW-1:0];

  // Templates above the configured count are refused at load
  logic unused_tmpl;
  assign unused_tmpl = ^req_tmpl;

  // Stage 0: request registered while the RAMs read
  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= accept;
    end
    s1_tag   <= req_tag;
    s1_tick  <= req_tick;
    s1_ahead <= req_ctr_ahead;
    s1_tod   <= tod_bcd;
  end

  // Descriptor bits that only the load uses
  logic unused_desc;
  assign unused_desc = ^{s3_desc.loaded, s3_desc.load_count, s3_desc.sid, s3_desc.cut_low,
                        s3_desc.block_index, s3_desc.sum8_cover, s3_desc.sum8_cut,
                        s3_desc.sum8_base};

  // Stage 1: counters brought forward, field values formed
  bin_ctr_t [AppCtrs-1:0] ctr_bin;
  bcd_ctr_t [AppCtrs-1:0] ctr_bcd;
  field_t [MaxPatches-1:0] value;

  // Add a small amount to a counter. The carry out of the low bits steps
  // each higher bit whose lower bits are all ones, each found by its own
  // reduction, so the wrap is known without a carry chain.
  function automatic logic [AppCtrW:0] bin_add_small(input bin_ctr_t count,
                                                     input logic [CtrAddW-1:0] amount);
    logic [AppCtrW:0] result;
    logic [CtrAddW+1:0] low;
    logic carry;
    low = {1'b0, count[CtrAddW:0]} + (CtrAddW + 2)'(amount);
    carry = low[CtrAddW+1];
    result[CtrAddW:0] = low[CtrAddW:0];
    for (int i = CtrAddW + 1; i <= AppCtrW; i++) begin
      logic [AppCtrW-1:0] below;
      below = AppCtrW'((65'(1) << i) - 1) & ~AppCtrW'((65'(1) << (CtrAddW + 1)) - 1);
      if (i < AppCtrW) begin
        result[i] = count[i] ^ (carry && ((count & below) == below));
      end else begin
        result[i] = carry && ((count & below) == below);
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int c = 0; c < AppCtrs; c++) begin
      logic [CtrAddW-1:0] amount;
      logic wrapped;
      amount = CtrAddW'(s1_ahead[c]) + ctr_rd_pend[c];
      {wrapped, ctr_bin[c]} = bin_add_small(ctr_rd_word.bin[c], amount);
      // A count that wraps is below ten, so its low bits are its one digit
      ctr_bcd[c] = wrapped ? BcdW'(ctr_bin[c][3:0]) : bcd_add_small(ctr_rd_word.bcd[c], amount);
    end
  end

  function automatic logic [63:0] tick_field(input tick_t tick, input logic [2:0] arg);
    case (arg)
      TICK_FIELD_INSTR: return 64'(tick.instr);
      TICK_FIELD_SIDE: return 64'(tick.side);
      TICK_FIELD_PRICE: return tick.price;
      TICK_FIELD_QTY: return tick.qty;
      TICK_FIELD_FEED_SEQ: return 64'(tick.feed_seq);
      default: return 64'(tick.feed_time);
    endcase
  endfunction

  always_comb begin
    for (int j = 0; j < MaxPatches; j++) begin
      logic [CtrIdxW-1:0] index;
      field_t source;
      index  = desc_rdata.patch[j].arg[CtrIdxW-1:0];
      source = '0;
      case (desc_rdata.patch[j].kind)
        PATCH_BIN_CTR: source = FieldW'(ctr_bin[index]);
        PATCH_ASCII_CTR: begin
          for (int digit = 0; digit < BcdDigits; digit++) begin
            source[digit*8+:8] = {4'h3, ctr_bcd[index][digit*4+:4]};
          end
        end
        PATCH_BCD_TIME: source = FieldW'(s1_tod);
        PATCH_TICK_BIN: source = FieldW'(tick_field(s1_tick, desc_rdata.patch[j].arg[2:0]));
        default: source = '0;
      endcase
      value[j] = desc_rdata.patch_valid[j] ? (source & width_mask(desc_rdata.patch[j].width)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
    s2_tag  <= s1_tag;
    s2_desc <= desc_rdata;
    for (int j = 0; j < MaxPatches; j++) begin
      for (int b = 0; b < FieldBytes; b++) begin
        s2_cut_mask[j][b] <= (5'(b) < desc_rdata.cut_low[j]);
      end
      s2_high_even[j] <= desc_rdata.patch[j].offset[0] ^ desc_rdata.patch[j].width[0];
    end
    s2_value <= value;
    s2_tod   <= s1_tod;
  end

  // Stage 2: byte sum and aligned word sum of every field, added in trees
  function automatic logic [7:0] byte_tree(input field_t bytes);
    logic [ByteTreeIn-1:0][7:0] node;
    node = (ByteTreeIn * 8)'(bytes);
    for (int width = ByteTreeIn / 2; width >= 1; width /= 2) begin
      for (int i = 0; i < width; i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    return node[0];
  endfunction

  // Sum the even or the odd bytes of a field, to be placed high or low in the
  // payload words as the field lies
  function automatic logic [11:0] alternate_sum(input field_t bytes, input logic odd);
    logic [11:0] total;
    total = '0;
    for (int k = 0; k < FieldBytes / 2; k++) begin
      total = total + 12'(bytes[(2*k+int'(odd))*8+:8]);
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_tag   <= s2_tag;
    s3_desc  <= s2_desc;
    s3_value <= s2_value;
    s3_tod   <= s2_tod;
    for (int j = 0; j < MaxPatches; j++) begin
      // A field that ends on an even position carries its last byte high
      if (s2_high_even[j]) begin
        s3_high_bytes[j] <= alternate_sum(s2_value[j], 1'b0);
        s3_low_bytes[j]  <= alternate_sum(s2_value[j], 1'b1);
      end else begin
        s3_high_bytes[j] <= alternate_sum(s2_value[j], 1'b1);
        s3_low_bytes[j]  <= alternate_sum(s2_value[j], 1'b0);
      end
    end
  end

  // Pick each field's part of every SUM8 and add the parts in pairs, the
  // first pair with the base, so that stage 3 starts its SUM8 adds from
  // four registers
  always_ff @(posedge clk) begin
    logic [MaxPatches-1:0][7:0] byte_sum;
    logic [MaxPatches-1:0][7:0] cut_sum;
    for (int j = 0; j < MaxPatches; j++) begin
      field_t low_bytes;
      for (int b = 0; b < FieldBytes; b++) begin
        low_bytes[b*8+:8] = s2_cut_mask[j][b] ? s2_value[j][b*8+:8] : 8'h00;
      end
      byte_sum[j] = byte_tree(s2_value[j]);
      cut_sum[j]  = byte_tree(low_bytes);
    end
    for (int i = 0; i < MaxPatches; i++) begin
      logic [MaxPatches-1:0][7:0] part;
      for (int j = 0; j < MaxPatches; j++) begin
        if (s2_desc.sum8_cover[i][j]) begin
          part[j] = byte_sum[j];
        end else if (s2_desc.sum8_cut[i][j]) begin
          part[j] = cut_sum[j];
        end else begin
          part[j] = 8'h00;
        end
      end
      for (int k = 0; k < MaxPatches / 2; k++) begin
        if (k == 0) begin
          s3_part[i][k] <= s2_desc.sum8_base[i] + part[2*k] + part[2*k+1];
        end else begin
          s3_part[i][k] <= part[2*k] + part[2*k+1];
        end
      end
    end
  end

  // Stage 3: SUM8 digits, field sums added to the template sum
  logic [MaxPatches-1:0][23:0] sum8_ascii;
  field_t [MaxPatches-1:0] final_value;
  logic [14:0] high_total;
  logic [16:0] low_total;

  // Add the high and the low bytes of every field apart, and both halves in
  // the next stage
  always_comb begin
    high_total = '0;
    low_total  = 17'(s3_desc.sum);
    for (int j = 0; j < MaxPatches; j++) begin
      high_total = high_total + 15'(s3_high_bytes[j]);
      low_total  = low_total + 17'(s3_low_bytes[j]);
    end
  end

  // Add the SUM8 pair sums as one sum, which synthesis builds as a single
  // carry-save tree
  always_comb begin
    for (int i = 0; i < MaxPatches; i++) begin
      logic [7:0] sum8;
      sum8 = '0;
      for (int k = 0; k < MaxPatches / 2; k++) begin
        sum8 = sum8 + s3_part[i][k];
      end
      sum8_ascii[i] = ascii3(sum8);
      if (s3_desc.patch_valid[i] && (s3_desc.patch[i].kind == PATCH_SUM8)) begin
        final_value[i] = FieldW'(sum8_ascii[i]);
      end else begin
        final_value[i] = s3_value[i];
      end
    end
  end

  always_comb begin
    fill_data.len = s3_desc.len;
    fill_data.patch_valid = s3_desc.patch_valid;
    fill_data.value = final_value;
    for (int j = 0; j < MaxPatches; j++) begin
      fill_data.first[j] = {1'b0, s3_desc.patch[j].offset};
      fill_data.last[j]  = {1'b0, s3_desc.patch[j].offset} + 9'(s3_desc.patch[j].width) - 9'd1;
    end
  end

  assign early_value = s3_value;
  assign sum8_value  = sum8_ascii;
  assign fill_valid  = s3_valid;
  assign fill_tag    = s3_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
    s4_len <= s3_desc.len;
    s4_ctr_mask <= s3_desc.ctr_mask;
    s4_high_sum <= high_total;
    s4_low_sum <= low_total;
    s4_tod <= s3_tod;
    s4_tag <= s3_tag;
    for (int i = 0; i < MaxPatches; i++) begin
      logic [31:0] aligned;
      if (!(s3_desc.patch_valid[i] && (s3_desc.patch[i].kind == PATCH_SUM8))) begin
        aligned = '0;
      end else if (s3_desc.patch[i].offset[0]) begin
        aligned = {8'h00, sum8_ascii[i]};
      end else begin
        aligned = {sum8_ascii[i], 8'h00};
      end
      s4_sum8_words[2*i]   <= aligned[15:0];
      s4_sum8_words[2*i+1] <= aligned[31:16];
    end
  end

  // Stage 4: field bytes and SUM8 fields added
  always_ff @(posedge clk) begin
    logic [23:0] total;
    total = {1'b0, s4_high_sum, 8'h00} + 24'(s4_low_sum);
    for (int w = 0; w < Sum8Words; w++) begin
      total = total + 24'(s4_sum8_words[w]);
    end
    if (rst) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
    s5_len <= s4_len;
    s5_ctr_mask <= s4_ctr_mask;
    s5_sum <= total;
    s5_tod <= s4_tod;
    s5_tag <= s4_tag;
  end

  // Stage 5: folded sum out
  always_ff @(posedge clk) begin
    if (rst) begin
      info_valid <= 1'b0;
    end else begin
      info_valid <= s5_valid;
    end
    info_len <= s5_len;
    info_ctr_mask <= s5_ctr_mask;
    info_sum <= fold16(s5_sum);
    info_tod_bcd <= s5_tod;
    info_tag <= s5_tag;
  end
endmodule
