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

  typedef struct packed {
    job_id_t id;
    logic alt;
    rec_t rec;
  } open_t;

  logic take;
  logic took;

  // Each correction uses both lanes on two cycles, so take one every other cycle
  assign fix.ready = !took;
  assign take = fix.valid && fix.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      took <= 1'b0;
    end else begin
      took <= take;
    end
  end

  // Open: slot address held, slot valid bit looked up, then the RAM read
  // timed to return with the blocks. The RAMs register the address once per
  // macro column, so it leaves this unit a stage early.
  logic [FixBlockLead-1:0] open_valid;
  open_t [FixBlockLead-1:0] open_pipe;
  logic [SlotAddrW-1:0] slot_addr;
  logic open_stale;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_valid <= '0;
    end else begin
      open_valid <= {open_valid[FixBlockLead-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    open_pipe[0] <= '{id: fix.id, alt: fix.alt, rec: fix.rec};
    slot_addr <= {SlotAddrW'(fix.tmpl) << 1} | SlotAddrW'(fix.rec[0]);
    for (int i = 1; i < FixBlockLead; i++) begin
      open_pipe[i] <= open_pipe[i-1];
    end
    open_stale <= !slot_valid[slot_addr];
  end

  assign slot_re = open_valid[FixBlockLead-3];
  assign slot_raddr = slot_addr;
  assign tpow_re = slot_re;
  assign tpow_raddr = (SlotAddrW - 1)'(slot_addr >> 1);

  logic stale_held;

  always_ff @(posedge clk) begin
    if (open_valid[1]) begin
      stale_held <= open_stale;
    end
  end

  // Blocks in: patched record bytes and their ciphertext
  logic s1_valid;
  open_t s1_open;
  gblock_t [MaxPatchedBlocks-1:0] s1_plain;
  gblock_t [MaxPatchedBlocks-1:0] s1_cipher;

  assign s1_valid = open_valid[FixBlockLead-1];
  assign s1_open  = open_pipe[FixBlockLead-1];

  always_comb begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      if (BlkCountW'(k) < tpow_rdata.desc.count) begin
        s1_plain[k] =
            record_bytes(fix.blocks[k], tpow_rdata.desc.index[k], tpow_rdata.desc.len, 1'b1);
        s1_cipher[k] = s1_plain[k] ^
            stream_bytes(slot_rdata.stream[k], tpow_rdata.desc.index[k], tpow_rdata.desc.len);
      end else begin
        s1_plain[k]  = '0;
        s1_cipher[k] = '0;
      end
    end
  end

  // Second pair of products, block sums
  logic s2_valid;
  fire_info_t s2_info;
  gblock_t [1:0] s2_plain;
  gblock_t [1:0] s2_power;
  gblock_t [MaxPatchedBlocks-1:0] s2_cipher;
  gblock_t s2_base;
  logic [15:0] s2_sum;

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
          id: s1_open.id,
          alt: s1_open.alt,
          stale: stale_held || (slot_rdata.rec != s1_open.rec),
          odd_len: tpow_rdata.desc.len[0]
      };
      s2_plain <= {s1_plain[3], s1_plain[2]};
      s2_power <= {tpow_rdata.power[3], tpow_rdata.power[2]};
      s2_cipher <= s1_cipher;
      s2_base <= slot_rdata.tag_base;
      s2_sum <= slot_rdata.sum;
    end
  end

  // Sum the patched ciphertext blocks, then add them to the slot's sum in the
  // next cycle, while the products are on their way. Body blocks start at
  // odd payload offsets, behind the five header bytes.
  logic [MaxPatchedBlocks-1:0][SumW-1:0] s3_parts;
  logic [15:0] s3_base;

  always_ff @(posedge clk) begin
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      s3_parts[k] <= block_sum(s2_cipher[k], 1'b1);
    end
    s3_base <= s2_sum;
  end

  // Wait for the products. Stage k of a pipe holds the correction whose
  // second pair was issued k cycles ago.
  logic [MulLatency:1] valid_pipe;
  fire_info_t [MulLatency:1] info_pipe;
  gblock_t [MulLatency-1:1] base_pipe;
  logic [MulLatency-1:2][SumW-1:0] sum_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[MulLatency-1:1], s2_valid};
    end
  end

  always_ff @(posedge clk) begin
    info_pipe <= {info_pipe[MulLatency-1:1], s2_info};
    base_pipe <= {base_pipe[MulLatency-2:1], s2_base};
  end

  always_ff @(posedge clk) begin
    logic [SumW-1:0] total;
    total = SumW'(s3_base);
    for (int k = 0; k < MaxPatchedBlocks; k++) begin
      total = total + s3_parts[k];
    end
    sum_pipe[2] <= total;
    for (int k = 3; k < MulLatency; k++) begin
      sum_pipe[k] <= sum_pipe[k-1];
    end
  end

  // First pair of products arrives a cycle before the second
  gblock_t first_pair;
  gblock_t tag_next;
  gblock_t tag_q;
  logic tag_valid_q;
  job_id_t tag_id_q;
  logic tag_alt_q;
  logic tag_stale_q;
  logic [SumW-1:0] tag_sum_q;
  logic [15:0] slot_fold_q;

  // Fold the tag base into the first pair, so the tag takes one XOR level
  // less in front of its sum
  always_ff @(posedge clk) begin
    first_pair <= res_p[0] ^ res_p[1] ^ base_pipe[MulLatency-1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= valid_pipe[MulLatency];
    end
  end

  assign tag_next = first_pair ^ res_p[0] ^ res_p[1];

  // Fold the slot's sum to 16 bits a cycle ahead, so that the tag's sum adds
  // a narrow operand
  always_ff @(posedge clk) begin
    slot_fold_q <= fold_sum(sum_pipe[MulLatency-1]);
  end

  // Add the tag, whose first byte follows the content type, then fold the
  // sum in the next cycle
  always_ff @(posedge clk) begin
    tag_q <= tag_next;
    tag_id_q <= info_pipe[MulLatency].id;
    tag_alt_q <= info_pipe[MulLatency].alt;
    tag_stale_q <= info_pipe[MulLatency].stale;
    tag_sum_q <= block_sum(tag_next, info_pipe[MulLatency].odd_len) + SumW'(slot_fold_q);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag.valid <= 1'b0;
    end else begin
      tag.valid <= tag_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tag.id <= tag_id_q;
    tag.alt <= tag_alt_q;
    tag.stale <= tag_stale_q;
    tag.gcm_tag <= tag_q;
    tag.tcp_sum <= fold_sum(tag_sum_q);
  end

  // Results on the lanes are this unit's whenever the pipe expects them
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_res;
  assign unused_res = ^{res_valid, res_tag};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
