// NewReno congestion window

module mz_tmr_cc
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input cc_action_e action,
    input logic [31:0] cwnd,
    input logic [31:0] ssthresh,
    input logic [31:0] bytes_acked,
    input logic [31:0] acked,
    input logic [31:0] flight,
    input logic [15:0] mss,
    input logic [FloorW-1:0] floor,
    output logic [31:0] cwnd_out,
    output logic [31:0] ssthresh_out,
    output logic [31:0] bytes_acked_out,
    output logic changed
);
  localparam logic [31:0] WindowMax = 32'hffff_ffff;

  // Stage A: operands that need one add or compare
  logic [7:0] action_hot_a;
  logic [31:0] cwnd_a;
  logic [31:0] ssthresh_a;
  logic [31:0] bytes_acked_a;
  logic [31:0] acked_a;
  logic [15:0] mss_a;
  logic [FloorW-1:0] floor_a;
  logic acked_ge_mss_a;
  logic [31:0] ssthresh_new_a;
  logic [32:0] cwnd_less_acked_a;
  logic [32:0] bytes_sum_a;
  logic [31:0] cwnd_plus_mss_a;
  logic [17:0] mss3_a;
  logic [31:0] mss2;
  logic [32:0] cwnd_less_acked;
  logic [32:0] cwnd_plus_mss;
  logic [32:0] bytes_sum;

  mz_tmr_add #(
      .Width(33)
  ) u_bytes_add (
      .a({1'b0, bytes_acked}),
      .b({1'b0, acked}),
      .carry_in(1'b0),
      .sum(bytes_sum)
  );

  assign mss2 = 32'(mss) << 1;
  assign cwnd_less_acked = {1'b0, cwnd} - {1'b0, acked};
  assign cwnd_plus_mss = {1'b0, cwnd} + 33'(mss);

  always_ff @(posedge clk) begin
    action_hot_a <= 8'(1) << action;
    cwnd_a <= cwnd;
    ssthresh_a <= ssthresh;
    bytes_acked_a <= bytes_acked;
    acked_a <= acked;
    mss_a <= mss;
    floor_a <= floor;
    acked_ge_mss_a <= acked >= 32'(mss);
    ssthresh_new_a <= ((flight >> 1) > mss2) ? (flight >> 1) : mss2;
    cwnd_less_acked_a <= cwnd_less_acked;
    bytes_sum_a <= bytes_sum;
    cwnd_plus_mss_a <= cwnd_plus_mss[32] ? WindowMax : cwnd_plus_mss[31:0];
    mss3_a <= 18'(mss) + (18'(mss) << 1);
  end

  // Stage B: the window the action asks for
  logic [31:0] cwnd_b;
  logic [31:0] cwnd_old_b;
  logic [31:0] ssthresh_b;
  logic [31:0] bytes_acked_b;
  logic [FloorW-1:0] floor_b;
  logic [32:0] slow_start_sum;
  logic [32:0] partial_sum;
  logic [32:0] fast_sum;
  logic [33:0] avoid_diff;

  // Form the window sums with carry-select adders, which fit the stage with
  // the pick of the action behind them
  mz_tmr_add #(
      .Width(33)
  ) u_slow_start_add (
      .a({1'b0, cwnd_a}),
      .b(acked_ge_mss_a ? 33'(mss_a) : {1'b0, acked_a}),
      .carry_in(1'b0),
      .sum(slow_start_sum)
  );

  mz_tmr_add #(
      .Width(33)
  ) u_partial_add (
      .a({1'b0, cwnd_less_acked_a[31:0]}),
      .b(acked_ge_mss_a ? 33'(mss_a) : 33'd0),
      .carry_in(1'b0),
      .sum(partial_sum)
  );

  mz_tmr_add #(
      .Width(33)
  ) u_fast_add (
      .a({1'b0, ssthresh_new_a}),
      .b(33'(mss3_a)),
      .carry_in(1'b0),
      .sum(fast_sum)
  );

  mz_tmr_add #(
      .Width(34)
  ) u_avoid_sub (
      .a({1'b0, bytes_sum_a}),
      .b(~{2'b00, cwnd_a}),
      .carry_in(1'b1),
      .sum(avoid_diff)
  );

  always_ff @(posedge clk) begin
    cwnd_old_b <= cwnd_a;
    floor_b <= floor_a;
    cwnd_b <= cwnd_a;
    ssthresh_b <= ssthresh_a;
    bytes_acked_b <= bytes_acked_a;
    // Take the action one-hot, so its decode does not wait in front of the sums
    priority case (1'b1)
      action_hot_a[CC_SLOW_START]: begin
        cwnd_b <= slow_start_sum[32] ? WindowMax : slow_start_sum[31:0];
        bytes_acked_b <= '0;
      end
      action_hot_a[CC_AVOID]: begin
        // Grow by one segment for every window of bytes acknowledged
        if (!avoid_diff[33]) begin
          cwnd_b <= cwnd_plus_mss_a;
          bytes_acked_b <= avoid_diff[32] ? WindowMax : avoid_diff[31:0];
        end else begin
          bytes_acked_b <= bytes_sum_a[31:0];
        end
      end
      action_hot_a[CC_PARTIAL]: begin
        // An acknowledgment beyond the window deflates it to zero first
        if (cwnd_less_acked_a[32]) begin
          cwnd_b <= acked_ge_mss_a ? 32'(mss_a) : '0;
        end else begin
          cwnd_b <= partial_sum[32] ? WindowMax : partial_sum[31:0];
        end
        bytes_acked_b <= '0;
      end
      action_hot_a[CC_FULL]: begin
        cwnd_b <= ssthresh_a;
        bytes_acked_b <= '0;
      end
      action_hot_a[CC_INFLATE]: begin
        cwnd_b <= cwnd_plus_mss_a;
        bytes_acked_b <= '0;
      end
      action_hot_a[CC_FAST_RTX]: begin
        cwnd_b <= fast_sum[32] ? WindowMax : fast_sum[31:0];
        ssthresh_b <= ssthresh_new_a;
        bytes_acked_b <= '0;
      end
      action_hot_a[CC_TIMEOUT]: begin
        cwnd_b <= 32'(mss_a);
        ssthresh_b <= ssthresh_new_a;
        bytes_acked_b <= '0;
      end
      action_hot_a[CC_NONE]: begin
      end
      default: begin
      end
    endcase
  end

  // Stage C: never below the floor
  logic [31:0] cwnd_floored;

  assign cwnd_floored = (cwnd_b > 32'(floor_b)) ? cwnd_b : 32'(floor_b);

  always_ff @(posedge clk) begin
    cwnd_out <= cwnd_floored;
    ssthresh_out <= ssthresh_b;
    bytes_acked_out <= bytes_acked_b;
    changed <= cwnd_floored != cwnd_old_b;
  end
endmodule
