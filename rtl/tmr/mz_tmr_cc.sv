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
    input logic [StepW-1:0] step,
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
  logic [15:0] mss_a;
  logic [FloorW-1:0] floor_a;
  logic acked_ge_step_a;
  logic [StepW-1:0] step_a;
  logic [31:0] cwnd_plus_step_a;
  logic [31:0] ssthresh_new_a;
  logic [32:0] cwnd_less_acked_a;
  logic [32:0] bytes_sum_a;
  logic [31:0] cwnd_plus_mss_a;
  logic [32:0] slow_start_step_a;
  logic [32:0] partial_step_a;
  logic [31:0] mss2;
  logic [32:0] cwnd_less_acked;
  logic [32:0] cwnd_plus_mss;
  logic [32:0] cwnd_plus_step;
  logic acked_ge_step;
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

  mz_tmr_add #(
      .Width(33)
  ) u_less_acked_sub (
      .a({1'b0, cwnd}),
      .b(~{1'b0, acked}),
      .carry_in(1'b1),
      .sum(cwnd_less_acked)
  );

  mz_tmr_add #(
      .Width(33)
  ) u_plus_mss_add (
      .a({1'b0, cwnd}),
      .b(33'(mss)),
      .carry_in(1'b0),
      .sum(cwnd_plus_mss)
  );

  mz_tmr_add #(
      .Width(33)
  ) u_plus_step_add (
      .a({1'b0, cwnd}),
      .b(33'(step)),
      .carry_in(1'b0),
      .sum(cwnd_plus_step)
  );

  assign acked_ge_step = acked >= 32'(step);

  always_ff @(posedge clk) begin
    action_hot_a <= 8'(1) << action;
    cwnd_a <= cwnd;
    ssthresh_a <= ssthresh;
    bytes_acked_a <= bytes_acked;
    mss_a <= mss;
    floor_a <= floor;
    acked_ge_step_a <= acked_ge_step;
    step_a <= step;
    cwnd_plus_step_a <= cwnd_plus_step[32] ? WindowMax : cwnd_plus_step[31:0];
    ssthresh_new_a <= ((flight >> 1) > mss2) ? (flight >> 1) : mss2;
    cwnd_less_acked_a <= cwnd_less_acked;
    bytes_sum_a <= bytes_sum;
    cwnd_plus_mss_a <= cwnd_plus_mss[32] ? WindowMax : cwnd_plus_mss[31:0];
    slow_start_step_a <= acked_ge_step ? 33'(step) : {1'b0, acked};
    partial_step_a <= acked_ge_step ? 33'(step) : 33'd0;
  end

  // Stage B: the window sums
  logic [31:0] cwnd_old_b;
  logic [31:0] ssthresh_b;
  logic [31:0] bytes_acked_b;
  logic [FloorW-1:0] floor_b;
  logic [32:0] slow_start_sum;
  logic [32:0] partial_sum;
  logic [32:0] fast_sum;
  logic [33:0] avoid_diff;

  // Form the window sums with carry-select adders
  mz_tmr_add #(
      .Width(33)
  ) u_slow_start_add (
      .a({1'b0, cwnd_a}),
      .b(slow_start_step_a),
      .carry_in(1'b0),
      .sum(slow_start_sum)
  );

  mz_tmr_add #(
      .Width(33)
  ) u_partial_add (
      .a({1'b0, cwnd_less_acked_a[31:0]}),
      .b(partial_step_a),
      .carry_in(1'b0),
      .sum(partial_sum)
  );

  mz_tmr_add #(
      .Width(33)
  ) u_fast_add (
      .a({1'b0, ssthresh_new_a}),
      .b(33'(step_a)),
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

  // Register every candidate with its saturation, so the pick of the action
  // takes a stage of its own
  logic [7:0] action_hot_b;
  logic [31:0] ssthresh_new_b;
  logic [31:0] mss_b;
  logic [31:0] cwnd_plus_mss_b;
  logic [31:0] cwnd_plus_step_b;
  logic [31:0] slow_start_b;
  logic [31:0] partial_b;
  logic [31:0] deflated_b;
  logic partial_over_b;
  logic [31:0] fast_b;
  logic avoid_grow_b;
  logic [31:0] avoid_bytes_b;
  logic [31:0] bytes_sum_b;

  always_ff @(posedge clk) begin
    action_hot_b <= action_hot_a;
    cwnd_old_b <= cwnd_a;
    floor_b <= floor_a;
    ssthresh_b <= ssthresh_a;
    bytes_acked_b <= bytes_acked_a;
    ssthresh_new_b <= ssthresh_new_a;
    mss_b <= 32'(mss_a);
    cwnd_plus_mss_b <= cwnd_plus_mss_a;
    cwnd_plus_step_b <= cwnd_plus_step_a;
    slow_start_b <= slow_start_sum[32] ? WindowMax : slow_start_sum[31:0];
    partial_b <= partial_sum[32] ? WindowMax : partial_sum[31:0];
    deflated_b <= acked_ge_step_a ? 32'(step_a) : '0;
    partial_over_b <= cwnd_less_acked_a[32];
    fast_b <= fast_sum[32] ? WindowMax : fast_sum[31:0];
    avoid_grow_b <= !avoid_diff[33];
    avoid_bytes_b <= avoid_diff[32] ? WindowMax : avoid_diff[31:0];
    bytes_sum_b <= bytes_sum_a[31:0];
  end

  // Stage C: the window the action asks for
  logic [31:0] cwnd_c;
  logic [31:0] cwnd_old_c;
  logic [31:0] ssthresh_c;
  logic [31:0] bytes_acked_c;
  logic [FloorW-1:0] floor_c;

  always_ff @(posedge clk) begin
    cwnd_old_c <= cwnd_old_b;
    floor_c <= floor_b;
    cwnd_c <= cwnd_old_b;
    ssthresh_c <= ssthresh_b;
    bytes_acked_c <= bytes_acked_b;
    priority case (1'b1)
      action_hot_b[CC_SLOW_START]: begin
        cwnd_c <= slow_start_b;
        bytes_acked_c <= '0;
      end
      action_hot_b[CC_AVOID]: begin
        // Grow by one segment for every window of bytes acknowledged
        if (avoid_grow_b) begin
          cwnd_c <= cwnd_plus_mss_b;
          bytes_acked_c <= avoid_bytes_b;
        end else begin
          bytes_acked_c <= bytes_sum_b;
        end
      end
      action_hot_b[CC_PARTIAL]: begin
        // An acknowledgment beyond the window deflates it to zero first
        if (partial_over_b) begin
          cwnd_c <= deflated_b;
        end else begin
          cwnd_c <= partial_b;
        end
        bytes_acked_c <= '0;
      end
      action_hot_b[CC_FULL]: begin
        cwnd_c <= ssthresh_b;
        bytes_acked_c <= '0;
      end
      action_hot_b[CC_INFLATE]: begin
        cwnd_c <= cwnd_plus_step_b;
        bytes_acked_c <= '0;
      end
      action_hot_b[CC_FAST_RTX]: begin
        cwnd_c <= fast_b;
        ssthresh_c <= ssthresh_new_b;
        bytes_acked_c <= '0;
      end
      action_hot_b[CC_TIMEOUT]: begin
        cwnd_c <= mss_b;
        ssthresh_c <= ssthresh_new_b;
        bytes_acked_c <= '0;
      end
      action_hot_b[CC_NONE]: begin
      end
      default: begin
      end
    endcase
  end

  // Stage D: never below the floor
  logic [31:0] cwnd_floored;

  assign cwnd_floored = (cwnd_c > 32'(floor_c)) ? cwnd_c : 32'(floor_c);

  always_ff @(posedge clk) begin
    cwnd_out <= cwnd_floored;
    ssthresh_out <= ssthresh_c;
    bytes_acked_out <= bytes_acked_c;
    changed <= cwnd_floored != cwnd_old_c;
  end
endmodule
