// AES forward S-box, composite field

// Inversion in GF((2^4)^2) after an isomorphic mapping, as in "Design of
// Advanced Encryption System (AES) Algorithm Using ASIC Implementation for
// Internet of Things (IoT) Devices", section 2.1: map, Stage 1, nibble
// inverse, CombineXAXB, inverse map, affine transformation (Eq. 1). The
// nibble field is GF(2)[z]/(z^4 + z + 1) and the byte field GF(2^4)[x]/(x^2 +
// x + lambda) with lambda = 0xc. The bit equations of the maps and of the
// nibble inverse are derived for these polynomials, because the printed Eq. 3
// and Eq. 4 do not give an inverse in any of the three nibble fields.
//
// The cipher pipeline splits the S-box at the map. With MapIn cleared the
// input is taken as already mapped, and with MapOnly set the output is the
// mapped input. The defaults give the whole S-box.
module mz_aes_sbox #(
    parameter bit MapIn   = 1'b1,
    parameter bit MapOnly = 1'b0
) (
    input  logic [7:0] in,
    output logic [7:0] out
);
  logic [7:0] in_mapped;
  logic [7:0] mapped;
  logic [3:0] high;
  logic [3:0] low;
  logic [3:0] high_sq_lambda;
  logic [3:0] low_sq;
  logic [3:0] high_low;
  logic [3:0] stage1;
  logic [3:0] theta;
  logic [3:0] high_inv;
  logic [3:0] low_inv;
  logic [7:0] unmapped;

  function automatic logic [3:0] gf16_mul(input logic [3:0] a, input logic [3:0] b);
    logic [6:0] wide;
    wide = '0;
    for (int i = 0; i < 4; i++) begin
      if (b[i]) begin
        wide = wide ^ (7'(a) << i);
      end
    end
    // Reduce by z^4 = z + 1
    return wide[3:0] ^ {wide[6:4], 1'b0} ^ {1'b0, wide[6:4]};
  endfunction

  // Map into the composite field
  assign in_mapped[0] = in[0] ^ in[2];
  assign in_mapped[1] = in[1] ^ in[2] ^ in[5] ^ in[6] ^ in[7];
  assign in_mapped[2] = in[3];
  assign in_mapped[3] = in[1] ^ in[3] ^ in[6] ^ in[7];
  assign in_mapped[4] = in[1] ^ in[5] ^ in[7];
  assign in_mapped[5] = in[2] ^ in[3];
  assign in_mapped[6] = in[1] ^ in[4] ^ in[6] ^ in[7];
  assign in_mapped[7] = in[5] ^ in[7];
  assign mapped = MapIn ? in_mapped : in;
  assign high = mapped[7:4];
  assign low = mapped[3:0];

  // Stage 1: high^2 * lambda + high * low + low^2
  assign high_sq_lambda[0] = high[1] ^ high[2] ^ high[3];
  assign high_sq_lambda[1] = high[2] ^ high[3];
  assign high_sq_lambda[2] = high[0] ^ high[1] ^ high[2] ^ high[3];
  assign high_sq_lambda[3] = high[0] ^ high[3];
  assign low_sq[0] = low[0] ^ low[2];
  assign low_sq[1] = low[2];
  assign low_sq[2] = low[1] ^ low[3];
  assign low_sq[3] = low[3];
  assign high_low = gf16_mul(high, low);
  assign stage1 = high_sq_lambda ^ high_low ^ low_sq;

  // Invert the nibble
  assign theta[0] = stage1[0] ^ stage1[1] ^ stage1[2] ^ stage1[3] ^ (stage1[0] & stage1[2])
      ^ (stage1[1] & stage1[2]) ^ (stage1[0] & stage1[1] & stage1[2])
      ^ (stage1[1] & stage1[2] & stage1[3]);
  assign theta[1] = stage1[3] ^ (stage1[0] & stage1[1]) ^ (stage1[0] & stage1[2])
      ^ (stage1[1] & stage1[2]) ^ (stage1[1] & stage1[3]) ^ (stage1[0] & stage1[1] & stage1[3]);
  assign theta[2] = stage1[2] ^ stage1[3] ^ (stage1[0] & stage1[1]) ^ (stage1[0] & stage1[2])
      ^ (stage1[0] & stage1[3]) ^ (stage1[0] & stage1[2] & stage1[3]);
  assign theta[3] = stage1[1] ^ stage1[2] ^ stage1[3] ^ (stage1[0] & stage1[3])
      ^ (stage1[1] & stage1[3]) ^ (stage1[2] & stage1[3]) ^ (stage1[1] & stage1[2] & stage1[3]);

  // CombineXAXB: both halves of the inverse
  assign high_inv = gf16_mul(high, theta);
  assign low_inv = gf16_mul(high ^ low, theta);

  // Map back to GF(2^8)
  assign unmapped[0] = low_inv[0] ^ low_inv[2] ^ high_inv[1];
  assign unmapped[1] = high_inv[0] ^ high_inv[3];
  assign unmapped[2] = low_inv[2] ^ high_inv[1];
  assign unmapped[3] = low_inv[2];
  assign unmapped[4] = low_inv[2] ^ low_inv[3] ^ high_inv[2];
  assign unmapped[5] = low_inv[1] ^ low_inv[3] ^ high_inv[1];
  assign unmapped[6] = low_inv[1] ^ low_inv[2] ^ high_inv[0] ^ high_inv[1];
  assign unmapped[7] = low_inv[1] ^ low_inv[3] ^ high_inv[1] ^ high_inv[3];

  // Affine transformation with the constant 0x63
  logic [7:0] substituted;

  for (genvar i = 0; i < 8; i++) begin : g_affine
    localparam logic [7:0] Constant = 8'h63;
    assign substituted[i] = unmapped[i] ^ unmapped[(i+4)%8] ^ unmapped[(i+5)%8]
        ^ unmapped[(i+6)%8] ^ unmapped[(i+7)%8] ^ Constant[i];
  end

  assign out = MapOnly ? in_mapped : substituted;
endmodule
