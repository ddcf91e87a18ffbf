// Carry-select adder

// Each block adds with and without a carry in, and the carries of the lower
// blocks pick the sums, so an add of up to 34 bits fits one stage where the
// ripple sum that synthesis builds does not.
module mz_tmr_add #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [Width-1:0] sum
);
  localparam int unsigned Blocks = 4;
  localparam int unsigned BlockW = (Width + Blocks - 1) / Blocks;
  localparam int unsigned PadW = BlockW * Blocks;

  logic [PadW-1:0] a_pad;
  logic [PadW-1:0] b_pad;
  // The padding bits of the sum and the last carry are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadW-1:0] sum_pad;
  logic [Blocks:0] carry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_pad = PadW'(a);
  assign b_pad = PadW'(b);
  assign carry[0] = carry_in;

  for (genvar i = 0; i < Blocks; i++) begin : g_block
    logic [BlockW:0] plain;
    logic [BlockW:0] plus_one;

    assign plain = {1'b0, a_pad[i*BlockW+:BlockW]} + {1'b0, b_pad[i*BlockW+:BlockW]};
    assign plus_one = {1'b0, a_pad[i*BlockW+:BlockW]} + {1'b0, b_pad[i*BlockW+:BlockW]} + 1'b1;
    assign sum_pad[i*BlockW+:BlockW] = carry[i] ? plus_one[BlockW-1:0] : plain[BlockW-1:0];
    assign carry[i+1] = carry[i] ? plus_one[BlockW] : plain[BlockW];
  end

  assign sum = sum_pad[Width-1:0];
endmodule
