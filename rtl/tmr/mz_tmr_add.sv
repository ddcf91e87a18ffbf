// Carry-select adder

// The low half's carry picks one of two high sums, so an add of up to 34 bits
// fits one stage where a ripple sum does not.
module mz_tmr_add #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    output logic [Width-1:0] sum
);
  localparam int unsigned LowW = Width / 2;
  localparam int unsigned HighW = Width - LowW;

  logic [LowW:0] low;
  logic [HighW-1:0] high;
  logic [HighW-1:0] high_carry;

  assign low = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]};
  assign high = a[Width-1:LowW] + b[Width-1:LowW];
  assign high_carry = a[Width-1:LowW] + b[Width-1:LowW] + 1'b1;
  assign sum = {low[LowW] ? high_carry : high, low[LowW-1:0]};
endmodule
