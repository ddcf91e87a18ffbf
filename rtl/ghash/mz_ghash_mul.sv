// GF(2^128) multiplier, three stages

module mz_ghash_mul
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned Chunks = 8,
    localparam int unsigned ChunkW = 128 / Chunks,
    localparam int unsigned PartW  = 128 + ChunkW - 1,
    localparam int unsigned FullW  = 255
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input gblock_t in_a,
    input gblock_t in_b,
    input mul_tag_t in_tag,

    output logic out_valid,
    output gblock_t out_p,
    output mul_tag_t out_tag
);
  logic [127:0] poly_a;
  logic [127:0] poly_b;
  logic [Chunks-1:0][PartW-1:0] part;
  logic [Chunks-1:0][PartW-1:0] part_q;
  logic [FullW-1:0] full;
  logic [FullW-1:0] full_q;
  logic [127:0] reduced;
  logic [1:0] valid_q;
  mul_tag_t [1:0] tag_q;

  // Map bytes to polynomial coefficients: the top bit of byte 0 is x^0
  function automatic logic [127:0] swap_bits(input logic [127:0] value);
    logic [127:0] result;
    for (int k = 0; k < 16; k++) begin
      for (int j = 0; j < 8; j++) begin
        result[8*k+7-j] = value[8*k+j];
      end
    end
    return result;
  endfunction

  assign poly_a = swap_bits(in_a);
  assign poly_b = swap_bits(in_b);

  // Stage 1: partial products of a with each 16-bit chunk of b
  always_comb begin
    for (int k = 0; k < Chunks; k++) begin
      part[k] = '0;
      for (int j = 0; j < ChunkW; j++) begin
        if (poly_b[ChunkW*k+j]) begin
          part[k] = part[k] ^ (PartW'(poly_a) << j);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    part_q <= part;
  end

  // Stage 2: carry-less sum of the shifted partial products
  always_comb begin
    full = '0;
    for (int k = 0; k < Chunks; k++) begin
      full = full ^ (FullW'(part_q[k]) << (ChunkW * k));
    end
  end

  always_ff @(posedge clk) begin
    full_q <= full;
  end

  // Stage 3: reduce by x^128 + x^7 + x^2 + x + 1, in two folds
  always_comb begin
    logic [126:0] high;
    logic [133:0] once;
    logic [  5:0] carry;
    high = full_q[FullW-1:128];
    once = {6'd0, full_q[127:0]} ^ {7'd0, high} ^ {6'd0, high, 1'b0} ^ {5'd0, high, 2'b0}
        ^ {high, 7'b0};
    carry = once[133:128];
    reduced = once[127:0] ^ {122'd0, carry} ^ {121'd0, carry, 1'b0} ^ {120'd0, carry, 2'b0}
        ^ {115'd0, carry, 7'b0};
  end

  always_ff @(posedge clk) begin
    out_p <= swap_bits(reduced);
  end

  // Valid and tag alongside the data
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q   <= '0;
      out_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[0], in_valid};
      out_valid <= valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    tag_q   <= {tag_q[0], in_tag};
    out_tag <= tag_q[1];
  end
endmodule
