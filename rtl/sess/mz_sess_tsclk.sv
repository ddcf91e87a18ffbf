// TCP timestamp clock from the PTP time

// The clock is the PTP time in nanoseconds shifted right by TS_SHIFT. It
// follows ptp_time by small increments, two cycles behind it. A step of the
// PTP time, a shift change or reset starts a resynchronisation that computes
// seconds * 10^9 + nanoseconds by shift and add in about 70 cycles; the clock
// holds its value meanwhile.
module mz_sess_tsclk
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input ptp_t ptp_time,
    input logic [31:0] ts_shift,
    output logic [31:0] ts_clock
);
  localparam logic [29:0] NsPerSecond = 30'd1_000_000_000;
  localparam int unsigned MinShift = 12;
  localparam int unsigned MaxShift = 40;
  localparam int unsigned TotalW = 80;
  localparam int unsigned HalfW = TotalW / 2;
  localparam logic [31:0] StepLimit = 32'd4095;

  typedef enum logic [1:0] {
    TS_RESYNC_START,
    TS_RESYNC_LOW,
    TS_RESYNC_HIGH,
    TS_TRACK
  } ts_state_e;

  ts_state_e state;
  logic [5:0] shift;
  logic [5:0] shift_in;
  logic [5:0] shift_q;
  ptp_t ptp_q;
  logic [47:0] sec_prev;
  logic [31:0] ns_prev;
  logic [MaxShift-1:0] rem;
  logic [MaxShift:0] unit;

  logic [47:0] sample_sec;
  logic [31:0] sample_ns;
  logic [TotalW-1:0] acc;
  logic [TotalW-1:0] addend;
  logic [TotalW-1:0] sec_shifted;
  logic carry;
  logic [4:0] step;
  logic loaded;
  logic fresh;

  logic [31:0] delta;
  logic step_ok;
  logic [31:0] delta_q;
  logic step_ok_q;
  logic [MaxShift:0] rem_sum;

  // Register the inputs on entry
  always_ff @(posedge clk) begin
    ptp_q <= ptp_time;
    shift_in <= (ts_shift > 32'(MaxShift)) ? 6'(MaxShift) :
        (ts_shift < 32'(MinShift)) ? 6'(MinShift) : ts_shift[5:0];
  end

  assign shift = shift_in;
  assign unit  = (MaxShift + 1)'(1) << shift_q;

  // Nanoseconds since the last cycle, within the same or the next second
  always_comb begin
    delta   = '0;
    step_ok = 1'b0;
    if (ptp_q[79:32] == sec_prev && ptp_q[31:0] >= ns_prev) begin
      delta   = ptp_q[31:0] - ns_prev;
      step_ok = (delta <= StepLimit);
    end else if (ptp_q[79:32] == sec_prev + 1'b1 && ptp_q[31:0] < ns_prev) begin
      delta   = ptp_q[31:0] + 32'(NsPerSecond) - ns_prev;
      step_ok = (delta <= StepLimit);
    end
  end

  always_ff @(posedge clk) begin
    delta_q   <= delta;
    step_ok_q <= step_ok;
  end

  assign rem_sum = {1'b0, rem} + (MaxShift + 1)'(delta_q);
  assign addend  = NsPerSecond[step] ? sec_shifted : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= TS_RESYNC_START;
      ts_clock <= '0;
      shift_q <= 6'(MinShift);
      step <= '0;
      carry <= 1'b0;
      loaded <= 1'b0;
      fresh <= 1'b0;
    end else begin
      fresh <= 1'b0;
      sec_prev <= ptp_q[79:32];
      ns_prev <= ptp_q[31:0];
      case (state)
        // Take a sample and start the sum
        TS_RESYNC_START: begin
          shift_q <= shift;
          sample_sec <= ptp_q[79:32];
          sample_ns <= ptp_q[31:0];
          sec_shifted <= TotalW'(ptp_q[79:32]);
          acc <= TotalW'(ptp_q[31:0]);
          step <= '0;
          loaded <= 1'b0;
          state <= TS_RESYNC_LOW;
        end
        // Add one shifted copy of the seconds per bit of 10^9, in two halves
        TS_RESYNC_LOW: begin
          {carry, acc[HalfW-1:0]} <= {1'b0, acc[HalfW-1:0]} + {1'b0, addend[HalfW-1:0]};
          state <= TS_RESYNC_HIGH;
        end
        TS_RESYNC_HIGH: begin
          acc[TotalW-1:HalfW] <= acc[TotalW-1:HalfW] + addend[TotalW-1:HalfW] + HalfW'(carry);
          sec_shifted <= sec_shifted << 1;
          if (step == 5'd29) begin
            state <= TS_TRACK;
          end else begin
            step  <= step + 1'b1;
            state <= TS_RESYNC_LOW;
          end
        end
        default: begin
          if (!loaded) begin
            // First cycle after the sum: load the clock and remainder, and
            // count the time since the sample from there
            loaded <= 1'b1;
            fresh <= 1'b1;
            ts_clock <= 32'(acc >> shift_q);
            rem <= acc[MaxShift-1:0] & MaxShift'(unit - 1'b1);
            sec_prev <= sample_sec;
            ns_prev <= sample_ns;
          end else if (fresh) begin
            // The step registered in this cycle is from before the load
          end else if (!step_ok_q || shift != shift_q) begin
            state <= TS_RESYNC_START;
          end else if (rem_sum >= unit) begin
            ts_clock <= ts_clock + 1'b1;
            rem <= MaxShift'(rem_sum - unit);
          end else begin
            rem <= MaxShift'(rem_sum);
          end
        end
      endcase
    end
  end
endmodule
