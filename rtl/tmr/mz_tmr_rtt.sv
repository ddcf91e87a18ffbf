// RTT estimator

module mz_tmr_rtt
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input logic first,
    input tmr_time_t sample,
    input logic [SrttW-1:0] srtt8,
    input logic [RttvarW-1:0] rttvar4,
    input logic [31:0] rto_min,
    input logic [31:0] rto_max,
    output logic [SrttW-1:0] srtt8_out,
    output logic [RttvarW-1:0] rttvar4_out,
    output logic [31:0] rto_out
);
  localparam int unsigned RawW = SrttW + 1;

  // SRTT is kept times 8 and RTTVAR times 4, so both gains are shifts. A
  // sample is held below 2^31 ticks, the longest interval of the timers.
  localparam int unsigned SampleW = 31;

  logic [SampleW-1:0] sample_held;

  assign sample_held = sample[SampleW] ? '1 : sample[SampleW-1:0];

  // Stage A: decayed terms and the error
  logic [SrttW-1:0] srtt_keep_a;
  logic [SrttW-1:0] sample_term_a;
  logic [RttvarW-1:0] rttvar_keep_a;
  logic [RttvarW-1:0] error_a;
  logic [SrttW-1:0] srtt_whole;
  logic [SrttW:0] error_up;
  logic [RttvarW-1:0] error_down;

  assign srtt_whole = srtt8 >> 3;

  // Subtract both ways at once. The borrow of the upward difference tells
  // which one is the error, so no compare waits in front of the pick.
  mz_tmr_add #(
      .Width(SrttW + 1)
  ) u_error_up (
      .a({1'b0, SrttW'(sample_held)}),
      .b(~{1'b0, srtt_whole}),
      .carry_in(1'b1),
      .sum(error_up)
  );

  mz_tmr_add #(
      .Width(RttvarW)
  ) u_error_down (
      .a(RttvarW'(srtt_whole)),
      .b(~RttvarW'(sample_held)),
      .carry_in(1'b1),
      .sum(error_down)
  );

  logic [  SrttW-1:0] srtt_keep;
  logic [RttvarW-1:0] rttvar_keep;

  mz_tmr_add #(
      .Width(SrttW)
  ) u_srtt_keep (
      .a(srtt8),
      .b(~(srtt8 >> 3)),
      .carry_in(1'b1),
      .sum(srtt_keep)
  );

  mz_tmr_add #(
      .Width(RttvarW)
  ) u_rttvar_keep (
      .a(rttvar4),
      .b(~(rttvar4 >> 2)),
      .carry_in(1'b1),
      .sum(rttvar_keep)
  );

  // Both estimates are zero until the first sample, so their decayed terms
  // need no select there
  always_ff @(posedge clk) begin
    srtt_keep_a   <= srtt_keep;
    rttvar_keep_a <= rttvar_keep;
    if (first) begin
      sample_term_a <= SrttW'(sample_held) << 3;
      error_a <= RttvarW'(sample_held) << 1;
    end else begin
      sample_term_a <= SrttW'(sample_held);
      error_a <= error_up[SrttW] ? error_down : RttvarW'(error_up);
    end
  end

  // Stage B: new SRTT and RTTVAR
  logic [  SrttW-1:0] srtt8_b;
  logic [RttvarW-1:0] rttvar4_b;
  logic [  SrttW-1:0] srtt8_sum;
  logic [RttvarW-1:0] rttvar4_sum;

  mz_tmr_add #(
      .Width(SrttW)
  ) u_srtt_add (
      .a(srtt_keep_a),
      .b(sample_term_a),
      .carry_in(1'b0),
      .sum(srtt8_sum)
  );

  mz_tmr_add #(
      .Width(RttvarW)
  ) u_rttvar_add (
      .a(rttvar_keep_a),
      .b(error_a),
      .carry_in(1'b0),
      .sum(rttvar4_sum)
  );

  always_ff @(posedge clk) begin
    srtt8_b   <= srtt8_sum;
    rttvar4_b <= rttvar4_sum;
  end

  // Stage C: SRTT plus the larger of one tick and 4 RTTVAR
  logic [SrttW-1:0] srtt8_c;
  logic [RttvarW-1:0] rttvar4_c;
  logic [RawW-1:0] rto_raw_c;

  logic [RawW-1:0] rto_raw_sum;

  // A zero RTTVAR term enters as the carry, so no select waits in front of the sum
  mz_tmr_add #(
      .Width(RawW)
  ) u_rto_add (
      .a(RawW'(srtt8_b >> 3)),
      .b(RawW'(rttvar4_b)),
      .carry_in(rttvar4_b == '0),
      .sum(rto_raw_sum)
  );

  always_ff @(posedge clk) begin
    srtt8_c   <= srtt8_b;
    rttvar4_c <= rttvar4_b;
    rto_raw_c <= rto_raw_sum;
  end

  // Stage D: clamp to the configured bounds
  always_ff @(posedge clk) begin
    srtt8_out   <= srtt8_c;
    rttvar4_out <= rttvar4_c;
    if (rto_raw_c > RawW'(rto_max)) begin
      rto_out <= rto_max;
    end else if (rto_raw_c < RawW'(rto_min)) begin
      rto_out <= rto_min;
    end else begin
      rto_out <= rto_raw_c[31:0];
    end
  end
endmodule
