// PTP time to BCD time of day

module mz_tmpl_tod
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,
    input ptp_t ptp_time,
    input logic signed [31:0] tod_offset,
    output logic ready,
    output logic [TodW-1:0] sample_bcd
);
  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 30;
  localparam int unsigned WideW = 50;
  localparam int unsigned DayRemW = 17;
  localparam logic [NsW-1:0] NsPerUs = NsW'(1000);
  localparam logic [NsW-1:0] NsPerSec = NsW'(1_000_000_000);
  localparam logic [WideW-1:0] SecPerDay = WideW'(86400);
  localparam int unsigned NegBiasShift = 16;
  localparam int unsigned NsDigits = 6;
  localparam int unsigned SodDigits = 5;

  typedef enum logic [2:0] {
    SYNC_IDLE,
    SYNC_BIAS,
    SYNC_DAY,
    SYNC_SOD,
    SYNC_FINISH,
    SYNC_LOCK
  } sync_state_e;

  // Tracked microsecond window and its BCD value
  logic [SecW-1:0] track_sec;
  logic [SecW-1:0] track_sec_next;
  logic [NsW-1:0] ns_lo;
  logic [NsW-1:0] ns_hi;
  logic [NsW-1:0] ns_hi2;
  logic last_us;
  logic [TodW-1:0] bcd;
  logic [TodW-1:0] bcd_next;
  logic signed [31:0] offset_q;
  logic locked;

  ptp_t ptp_q;
  logic [SecW-1:0] ptp_sec;
  logic [NsW-1:0] ptp_ns;
  logic ptp_in_cur;
  logic ptp_in_next;

  // Resynchronization engines
  sync_state_e sync_state;
  logic [SecW-1:0] sync_sec;
  logic [NsW-1:0] sync_ns;
  logic [WideW-1:0] day_num;
  logic [DayRemW-1:0] day_rem;
  logic [DayRemW:0] day_trial;
  logic [5:0] day_step;
  logic [NsW-1:0] ns_rem;
  logic [NsW-1:0] ns_div;
  logic [2:0] ns_digit;
  logic [1:0] ns_bit;
  logic [2:0] ns_quot;
  logic [23:0] ns_bcd;
  logic ns_busy;
  logic [16:0] sod_div;
  logic [2:0] sod_digit;
  logic [1:0] sod_bit;
  logic [2:0] sod_quot;
  logic [19:0] sod_bcd;

  // Next time of day in BCD, one microsecond on
  function automatic logic [TodW-1:0] tod_inc(input logic [TodW-1:0] value);
    logic [TodW-1:0] result;
    logic carry;
    result = value;
    carry  = 1'b1;
    for (int digit = 0; digit < 6; digit++) begin
      if (carry) begin
        if (value[digit*4+:4] == 4'd9) begin
          result[digit*4+:4] = 4'd0;
        end else begin
          result[digit*4+:4] = value[digit*4+:4] + 4'd1;
          carry = 1'b0;
        end
      end
    end
    // Seconds and minutes wrap at 59
    for (int pair = 0; pair < 2; pair++) begin
      if (carry) begin
        if (value[24+pair*8+:4] != 4'd9) begin
          result[24+pair*8+:4] = value[24+pair*8+:4] + 4'd1;
          carry = 1'b0;
        end else if (value[28+pair*8+:4] != 4'd5) begin
          result[24+pair*8+:4] = 4'd0;
          result[28+pair*8+:4] = value[28+pair*8+:4] + 4'd1;
          carry = 1'b0;
        end else begin
          result[24+pair*8+:8] = 8'h00;
        end
      end
    end
    // Hours wrap at 23
    if (carry) begin
      if (value[47:40] == 8'h23) begin
        result[47:40] = 8'h00;
      end else if (value[43:40] == 4'd9) begin
        result[43:40] = 4'd0;
        result[47:44] = value[47:44] + 4'd1;
      end else begin
        result[43:40] = value[43:40] + 4'd1;
      end
    end
    return result;
  endfunction

  // Divisor of each digit, most significant first, shifted for its first step
  function automatic logic [NsW-1:0] ns_divisor(input logic [2:0] digit);
    case (digit)
      3'd0: return NsW'(800_000_000);
      3'd1: return NsW'(80_000_000);
      3'd2: return NsW'(8_000_000);
      3'd3: return NsW'(800_000);
      3'd4: return NsW'(80_000);
      default: return NsW'(8_000);
    endcase
  endfunction

  function automatic logic [16:0] sod_divisor(input logic [2:0] digit);
    case (digit)
      3'd0: return 17'd72000;
      3'd1: return 17'd28800;
      3'd2: return 17'd2400;
      3'd3: return 17'd480;
      default: return 17'd40;
    endcase
  endfunction

  // Tens digits of hours, minutes and seconds need fewer steps
  function automatic logic [1:0] sod_last_bit(input logic [2:0] digit);
    case (digit)
      3'd0: return 2'd1;
      3'd2: return 2'd2;
      3'd4: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Classify the PTP time against the tracked window
  assign ptp_sec = ptp_q[PtpW-1-:SecW];
  assign ptp_ns  = ptp_q[NsW-1:0];

  always_comb begin
    ptp_in_cur = (ptp_sec == track_sec) && (ptp_ns >= ns_lo) && (ptp_ns < ns_hi);
    if (last_us) begin
      ptp_in_next = (ptp_sec == track_sec_next) && (ptp_ns < NsPerUs);
    end else begin
      ptp_in_next = (ptp_sec == track_sec) && (ptp_ns >= ns_hi) && (ptp_ns < ns_hi2);
    end
  end

  // Offer the time of day of the registered PTP time, and take requests
  // only while that time lies in the window. A request therefore patches
  // the time of two cycles before it, which keeps ready off the PTP input.
  always_ff @(posedge clk) begin
    if (rst) begin
      ready <= 1'b0;
    end else begin
      ready <= locked && (sync_state == SYNC_IDLE) && (tod_offset == offset_q) &&
          (ptp_in_cur || ptp_in_next);
    end
    sample_bcd <= ptp_in_cur ? bcd : bcd_next;
  end

  // Nanoseconds stay below 2^30
  logic unused_ns;
  assign unused_ns = ^ptp_q[31:30];

  // Long division by the seconds of a day, one dividend bit a cycle
  assign day_trial = {day_rem, day_num[WideW-1]};

  always_ff @(posedge clk) begin
    ptp_q <= ptp_time;
  end

  // Follow the PTP time one microsecond at a time
  always_ff @(posedge clk) begin
    if (rst) begin
      locked <= 1'b0;
      sync_state <= SYNC_IDLE;
      ns_busy <= 1'b0;
    end else begin
      case (sync_state)
        SYNC_IDLE: begin
          if (!locked || (tod_offset != offset_q) || !(ptp_in_cur || ptp_in_next)) begin
            locked <= 1'b0;
            sync_state <= SYNC_BIAS;
            sync_sec <= ptp_sec;
            sync_ns <= ptp_ns;
            offset_q <= tod_offset;
          end else if (ptp_in_next) begin
            bcd <= bcd_next;
            bcd_next <= tod_inc(bcd_next);
            if (last_us) begin
              track_sec <= track_sec_next;
              track_sec_next <= track_sec_next + SecW'(1);
              ns_lo <= '0;
              ns_hi <= NsPerUs;
              ns_hi2 <= NsPerUs + NsPerUs;
              last_us <= 1'b0;
            end else begin
              ns_lo   <= ns_hi;
              ns_hi   <= ns_hi2;
              ns_hi2  <= ns_hi2 + NsPerUs;
              last_us <= (ns_hi2 == NsPerSec);
            end
          end
        end

        // Bias a negative offset by a whole number of days
        SYNC_BIAS: begin
          day_num <= WideW'(sync_sec) + {{(WideW - 32) {offset_q[31]}}, offset_q} +
              ((offset_q < 0) ? (SecPerDay << NegBiasShift) : '0);
          day_rem <= '0;
          day_step <= '0;
          ns_rem <= sync_ns;
          ns_div <= ns_divisor(3'd0);
          ns_digit <= '0;
          ns_bit <= '0;
          ns_quot <= '0;
          ns_busy <= 1'b1;
          sync_state <= SYNC_DAY;
        end

        // Seconds of the day by restoring division
        SYNC_DAY: begin
          if (day_trial >= (DayRemW + 1)'(SecPerDay)) begin
            day_rem <= DayRemW'(day_trial - (DayRemW + 1)'(SecPerDay));
          end else begin
            day_rem <= DayRemW'(day_trial);
          end
          day_num  <= day_num << 1;
          day_step <= day_step + 6'd1;
          if (day_step == 6'(WideW - 1)) begin
            sync_state <= SYNC_SOD;
            sod_div <= sod_divisor(3'd0);
            sod_digit <= '0;
            sod_bit <= '0;
            sod_quot <= '0;
          end
        end

        SYNC_SOD: begin
          if (day_rem[16:0] >= sod_div) begin
            day_rem[16:0] <= day_rem[16:0] - sod_div;
          end
          sod_div  <= sod_div >> 1;
          sod_quot <= {sod_quot[1:0], day_rem[16:0] >= sod_div};
          sod_bit  <= sod_bit + 2'd1;
          if (sod_bit == sod_last_bit(sod_digit)) begin
            sod_bcd   <= {sod_bcd[15:0], sod_quot, day_rem[16:0] >= sod_div};
            sod_bit   <= '0;
            sod_quot  <= '0;
            sod_digit <= sod_digit + 3'd1;
            sod_div   <= sod_divisor(sod_digit + 3'd1);
            if (sod_digit == 3'(SodDigits - 1)) begin
              sync_state <= SYNC_FINISH;
            end
          end
        end

        SYNC_FINISH: begin
          if (!ns_busy) begin
            bcd <= {sod_bcd, day_rem[3:0], ns_bcd};
            ns_lo <= sync_ns - ns_rem;
            track_sec <= sync_sec;
            track_sec_next <= sync_sec + SecW'(1);
            sync_state <= SYNC_LOCK;
          end
        end

        SYNC_LOCK: begin
          bcd_next <= tod_inc(bcd);
          ns_hi <= ns_lo + NsPerUs;
          ns_hi2 <= ns_lo + NsPerUs + NsPerUs;
          last_us <= (ns_lo + NsPerUs == NsPerSec);
          locked <= 1'b1;
          sync_state <= SYNC_IDLE;
        end

        default: sync_state <= SYNC_IDLE;
      endcase

      // Microsecond digits, in parallel with the day reduction
      if (ns_busy && (sync_state != SYNC_BIAS)) begin
        if (ns_rem >= ns_div) begin
          ns_rem <= ns_rem - ns_div;
        end
        ns_div  <= ns_div >> 1;
        ns_quot <= {ns_quot[1:0], ns_rem >= ns_div};
        ns_bit  <= ns_bit + 2'd1;
        if (ns_bit == 2'd3) begin
          ns_bcd   <= {ns_bcd[19:0], ns_quot, ns_rem >= ns_div};
          ns_quot  <= '0;
          ns_digit <= ns_digit + 3'd1;
          ns_div   <= ns_divisor(ns_digit + 3'd1);
          if (ns_digit == 3'(NsDigits - 1)) begin
            ns_busy <= 1'b0;
          end
        end
      end
    end
  end
endmodule
