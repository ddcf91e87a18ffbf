// Fire-time tag correction and TCP sum of one variant

module mz_ghash_fix
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SlotAddrW = $clog2(2 * CfgTemplates)
) (
    input logic clk,
    input logic rst,

    mz_gh_fix_if.dst fix,
    mz_tag_if.src tag,

    // Precompute slots and template powers
    output logic slot_re,
    output logic [SlotAddrW-1:0] slot_raddr,
    input slot_t slot_rdata,
    input logic [2*CfgTemplates-1:0] slot_valid,
    output logic tpow_re,
    output logic [SlotAddrW-2:0] tpow_raddr,
    input tpow_t tpow_rdata,

    // Multiplier lanes, always granted
    output logic [1:0] mul_req,
    output gblock_t [1:0] mul_a,
    output gblock_t [1:0] mul_b,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag
);
  typedef struct packed {
    job_id_t id;
    logic alt;
    logic stale;
    logic odd_len;
  } fire_info_t;

  logic take;

  // Stage 1: request, slot and powers
  logic s1_valid;
  job_id_t s1_id;
  logic s1_alt;
  logic s1_stale;
  rec_t s1_rec;
  logic [MaxPatchedBlocks-1:0][127:0] s1_blocks;
  gblock_t [MaxPatchedBlocks-1:0] s1_plain;
  gblock_t [MaxPatchedBlocks-1:0] s1_cipher;

  // Stage 2: second pair of products, block sums
  logic s2_valid;
  fire_info_t s2_info;
  gblock_t [1:0] s2_plain;
  gblock_t [1:0] s2_power;
  gblock_t [MaxPatchedBlocks-1:0] s2_cipher;
  gblock_t s2_base;
  logic [15:0] s2_sum;

  // Stage 3 onwards: sums and products
  // Stage k of a pipe holds a request taken k cycles ago
  logic [MulLatency+2:3] valid_pipe;
  fire_info_t [MulLatency+2:3] info_pipe;
  gblock_t [MulLatency+2:3] base_pipe;
  logic [SumW-1:0] s3_sum;
  logic [MulLatency+2:4][SumW-1:0] sum_pipe;
  gblock_t first_pair;
  gblock_t tag_q;
  logic tag_valid_q;
  fire_info_t tag_info_q;
  logic [SumW-1:0] tag_sum_base_q;

  // Take a request every other cycle, because each one uses both lanes twice
  assign fix.ready = !s1_valid;
  assign take = fix.valid && fix.ready;

  assign slot_re = take;
  assign slot_raddr = {SlotAddrW'(fix.tmpl) << 1} | SlotAddrW'(fix.rec[0]);
  assign tpow_re = take;
  assign tpow_raddr = (SlotAddrW - 1)'(fix.tmpl);

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_id <= fix.id;
      s1_alt <= fix.alt;
      s1_stale <= !slot_valid[slot_raddr];
      s1_rec <= fix.rec;
      s1_blocks <= fix.blocks;
    end
  end

  // Form the patched record bytes and their ciphertext
  always_comb begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      if (BlkCountW'(k) < tpow_rdata.desc.count) begin
        s1_plain[k] =
            record_bytes(s1_blocks[k], tpow_rdata.desc.index[k], tpow_rdata.desc.len, 1'b1);
        s1_cipher[k] = s1_plain[k] ^
            stream_bytes(slot_rdata.stream[k], tpow_rdata.desc.index[k], tpow_rdata.desc.len);
      end else begin
        s1_plain[k]  = '0;
        s1_cipher[k] = '0;
      end
    end
  end

  // Issue each patched block times its power, two per cycle
  always_comb begin
    mul_req = '0;
    mul_a   = '0;
    mul_b   = '0;
    if (s1_valid) begin
      mul_req = 2'b11;
      mul_a   = {s1_plain[1], s1_plain[0]};
      mul_b   = {tpow_rdata.power[1], tpow_rdata.power[0]};
    end else if (s2_valid) begin
      mul_req = 2'b11;
      mul_a   = s2_plain;
      mul_b   = s2_power;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_info <= '{
          id: s1_id,
          alt: s1_alt,
          stale: s1_stale || slot_rdata.rec != s1_rec,
          odd_len: tpow_rdata.desc.len[0]
      };
      s2_plain <= {s1_plain[3], s1_plain[2]};
      s2_power <= {tpow_rdata.power[3], tpow_rdata.power[2]};
      s2_cipher <= s1_cipher;
      s2_base <= slot_rdata.tag_base;
      s2_sum <= slot_rdata.sum;
    end
  end

  // Sum the patched ciphertext onto the slot's sum. Body blocks start at odd
  // payload offsets, behind the five header bytes.
  always_ff @(posedge clk) begin
    logic [SumW-1:0] total;
    total = SumW'(s2_sum);
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      total = total + block_sum(s2_cipher[k], 1'b1);
    end
    s3_sum <= total;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[MulLatency+1:3], s2_valid};
    end
  end

  always_ff @(posedge clk) begin
    info_pipe <= {info_pipe[MulLatency+1:3], s2_info};
    base_pipe <= {base_pipe[MulLatency+1:3], s2_base};
    sum_pipe  <= {sum_pipe[MulLatency+1:4], s3_sum};
  end

  // First pair of products arrives a cycle before the second
  always_ff @(posedge clk) begin
    first_pair <= res_p[0] ^ res_p[1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= valid_pipe[MulLatency+2];
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= first_pair ^ res_p[0] ^ res_p[1] ^ base_pipe[MulLatency+2];
    tag_info_q <= info_pipe[MulLatency+2];
    tag_sum_base_q <= sum_pipe[MulLatency+2];
  end

  // Add the tag, whose first byte follows the content type
  always_ff @(posedge clk) begin
    if (rst) begin
      tag.valid <= 1'b0;
    end else begin
      tag.valid <= tag_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tag.id <= tag_info_q.id;
    tag.alt <= tag_info_q.alt;
    tag.stale <= tag_info_q.stale;
    tag.gcm_tag <= tag_q;
    tag.tcp_sum <= fold_sum(tag_sum_base_q + block_sum(tag_q, tag_info_q.odd_len));
  end

  // Results on the lanes are this unit's whenever the pipe expects them
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_res;
  assign unused_res = ^{res_valid, res_tag};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
