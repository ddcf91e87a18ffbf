// PTP time to BCD time of day

module mz_tmpl_tod
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,
    input ptp_t ptp_time,
    input logic signed [31:0] tod_offset,
    output logic next_ok,
    output logic [TodW-1:0] sample_bcd
);
  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 30;
  localparam int unsigned DayRemW = 17;
  localparam int unsigned OffW = 32;
  localparam logic [NsW-1:0] NsPerUs = NsW'(1000);
  localparam logic [NsW-1:0] NsPerSec = NsW'(1_000_000_000);
  localparam logic [DayRemW+1:0] SecPerDay = (DayRemW + 2)'(86400);
  // The offset is divided as offset + 2^31, and 2^31 mod 86400 is taken back
  localparam logic [DayRemW+1:0] OffsetBack = (DayRemW + 2)'(86400 - 11648);
  localparam int unsigned NsDigits = 6;
  localparam int unsigned NsRemW = 10;
  localparam int unsigned UsW = 20;
  localparam int unsigned SodDigits = 5;

  typedef enum logic [2:0] {
    SYNC_IDLE,
    SYNC_BIAS,
    SYNC_DAY,
    SYNC_OFFSET,
    SYNC_WRAP,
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
  logic [TodW-1:0] bcd_step;
  logic [TodW-1:0] bcd_after;
  logic [NsW-1:0] ns_hi2_after;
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
  logic [SecW-1:0] day_num;
  logic [DayRemW-1:0] day_rem;
  logic [DayRemW:0] day_trial;
  logic [OffW-1:0] off_num;
  logic [DayRemW-1:0] off_rem;
  logic [DayRemW:0] off_trial;
  logic off_shift;
  logic [DayRemW+1:0] day_sum;
  (* keep *) logic [DayRemW-1:0] day_rem_step;
  (* keep *) logic [DayRemW-1:0] day_rem_wrap;
  (* keep *) logic [16:0] sod_rem;
  logic sod_take;
  logic [5:0] day_step;
  logic [SecW-1:0] track_sec_plus;
  logic [SecW-1:0] sync_sec_plus;
  logic [NsW-1:0] ns_num;
  logic [NsRemW-1:0] ns_rem;
  logic [NsRemW:0] ns_trial;
  logic [UsW-1:0] us_bits;
  logic [4:0] ns_step;
  logic ns_convert;
  logic [23:0] ns_bcd;
  logic [23:0] ns_bcd_adj;
  logic ns_busy;
  logic [16:0] sod_div;
  logic [2:0] sod_digit;
  logic [1:0] sod_bit;
  logic [2:0] sod_quot;
  logic [19:0] sod_bcd;

  // Next time of day in BCD, one microsecond on. A digit steps when every
  // digit below it is at its top value, and each such test is a reduction of
  // its own, so no carry runs digit by digit.
  localparam int unsigned TodDigits = TodW / 4;
  localparam logic [TodDigits-1:0][3:0] TodDigitTop = {
    4'd0, 4'd0, 4'd5, 4'd9, 4'd5, 4'd9, 4'd9, 4'd9, 4'd9, 4'd9, 4'd9, 4'd9
  };

  function automatic logic [TodW-1:0] tod_inc(input logic [TodW-1:0] value);
    logic [TodW-1:0] result;
    logic [TodDigits-1:0] at_top;
    logic [TodDigits-1:0] step;
    for (int digit = 0; digit < TodDigits; digit++) begin
      at_top[digit] = value[digit*4+:4] == TodDigitTop[digit];
    end
    // Hours wrap at 23, so the ones digit of hours is at its top at 9 or at 23
    // and the tens digit only at 23
    at_top[TodDigits-2] = (value[43:40] == 4'd9) || (value[47:40] == 8'h23);
    at_top[TodDigits-1] = value[47:40] == 8'h23;
    for (int digit = 0; digit < TodDigits; digit++) begin
      logic [TodDigits-1:0] below;
      below = TodDigits'((64'(1) << digit) - 1);
      step[digit] = (at_top & below) == below;
    end
    result = value;
    for (int digit = 0; digit < TodDigits; digit++) begin
      if (step[digit]) begin
        result[digit*4+:4] = at_top[digit] ? 4'd0 : value[digit*4+:4] + 4'd1;
      end
    end
    return result;
  endfunction

  // Divisor of each seconds digit, most significant first, shifted for its first step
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

  // Register the window of the PTP time. In the cycle after a change of the
  // window the registered flags are still of the old window, and no step is
  // taken then.
  logic in_cur_q;
  logic in_next_q;
  logic offset_same_q;
  logic settle;
  logic stepped;

  always_ff @(posedge clk) begin
    in_cur_q <= ptp_in_cur;
    in_next_q <= ptp_in_next;
    offset_same_q <= (tod_offset == offset_q);
  end

  // Offer the time of day of that PTP time in the next cycle, and say now
  // whether it will be good, so that the registered ready of a request lines
  // up with the sample it takes. A request therefore patches the time of
  // three cycles before it, which keeps ready off the PTP input. In the cycle
  // after a step the flags still name the old window, whose next microsecond
  // is now the current one, so the request is served from it.
  assign next_ok = locked && (sync_state == SYNC_IDLE) && offset_same_q &&
      (stepped ? in_next_q : (!settle && (in_cur_q || in_next_q)));

  always_ff @(posedge clk) begin
    sample_bcd <= (in_cur_q || stepped) ? bcd : bcd_next;
  end

  // Nanoseconds stay below 2^30
  logic unused_ns;
  assign unused_ns = ^ptp_q[31:30];

  // Long divisions by the seconds of a day, one dividend bit a cycle
  assign day_trial = {day_rem, day_num[SecW-1]};
  assign off_trial = {off_rem, off_num[OffW-1]};

  function automatic logic [DayRemW-1:0] day_step_rem(input logic [DayRemW:0] trial);
    return (trial >= (DayRemW + 1)'(SecPerDay)) ? DayRemW'(trial - (DayRemW + 1)'(SecPerDay)) :
        DayRemW'(trial);
  endfunction

  // Form the remainder steps of every state apart from the state, so that
  // the state selects among finished results. The results carry the keep
  // attribute, because synthesis otherwise shares one adder among them and
  // puts the state decode in front of its carry chain.
  always_comb begin
    day_rem_step = day_step_rem(day_trial);
    if (day_sum >= (SecPerDay << 1)) begin
      day_rem_wrap = DayRemW'(day_sum - (SecPerDay << 1));
    end else if (day_sum >= SecPerDay) begin
      day_rem_wrap = DayRemW'(day_sum - SecPerDay);
    end else begin
      day_rem_wrap = DayRemW'(day_sum);
    end
    sod_take = day_rem[16:0] >= sod_div;
    sod_rem  = sod_take ? day_rem[16:0] - sod_div : day_rem[16:0];
  end

  // The next second is kept ready in registers, so that no wide increment
  // sits behind a window decision. Each increment takes two cycles, and its
  // input is steady for far longer.
  logic [SecW/2:0] track_low;
  logic [SecW/2:0] sync_low;

  always_ff @(posedge clk) begin
    track_low <= (SecW / 2 + 1)'(track_sec_next[SecW/2-1:0]) + (SecW / 2 + 1)'(1);
    sync_low <= (SecW / 2 + 1)'(sync_sec[SecW/2-1:0]) + (SecW / 2 + 1)'(1);
    track_sec_plus <= {
      track_sec_next[SecW-1:SecW/2] + (SecW / 2)'(track_low[SecW/2]), track_low[SecW/2-1:0]
    };
    sync_sec_plus <= {
      sync_sec[SecW-1:SecW/2] + (SecW / 2)'(sync_low[SecW/2]), sync_low[SecW/2-1:0]
    };
  end

  // The top bit of the adjusted digits leaves with the shift
  logic unused_adj;
  assign unused_adj = ns_bcd_adj[23];

  // Microseconds by long division by 1,000, then to BCD by double dabble
  assign ns_trial   = {ns_rem, ns_num[NsW-1]};

  always_comb begin
    for (int digit = 0; digit < NsDigits; digit++) begin
      ns_bcd_adj[digit*4+:4] = (ns_bcd[digit*4+:4] >= 4'd5) ? ns_bcd[digit*4+:4] + 4'd3 :
          ns_bcd[digit*4+:4];
    end
  end

  always_ff @(posedge clk) begin
    ptp_q <= ptp_time;
  end

  // Add the two remainders in every cycle. They hold still in SYNC_OFFSET,
  // so the sum is ready for SYNC_WRAP without a state decode in front of
  // its adder.
  always_ff @(posedge clk) begin
    day_sum <= (DayRemW + 2)'(day_rem) + (DayRemW + 2)'(off_rem) + OffsetBack;
  end

  // Divide the offset in the last SecW - OffW cycles of the day division. The
  // shift is flagged a cycle ahead, because the state decode that it needs
  // reaches every bit of both registers.
  always_ff @(posedge clk) begin
    if (sync_state == SYNC_BIAS) begin
      off_num <= {!offset_q[31], offset_q[30:0]};
      off_rem <= '0;
    end else if (off_shift) begin
      off_rem <= day_step_rem(off_trial);
      off_num <= off_num << 1;
    end
  end

  always_ff @(posedge clk) begin
    off_shift <= (sync_state == SYNC_DAY) && (day_step != 6'(SecW - 1)) &&
        (day_step + 6'd1 >= 6'(SecW - OffW));
    if (rst) begin
      off_shift <= 1'b0;
    end
  end

  // Form the next microsecond step in every cycle, ahead of its use. A step is
  // never taken in the cycle after another one or after the lock, so the
  // registers always hold the step of the current values, and the state decode
  // never reaches the adders.
  always_ff @(posedge clk) begin
    bcd_after <= tod_inc(bcd_next);
    ns_hi2_after <= ns_hi2 + NsPerUs;
  end

  // Follow the PTP time one microsecond at a time. The reset is applied
  // last and to the control state only, so it stays out of the data paths.
  always_ff @(posedge clk) begin
    settle  <= 1'b0;
    stepped <= 1'b0;
    case (sync_state)
      SYNC_IDLE: begin
        if (settle) begin
          sync_state <= SYNC_IDLE;
        end else if (!locked || !offset_same_q || !(in_cur_q || in_next_q)) begin
          locked <= 1'b0;
          sync_state <= SYNC_BIAS;
          sync_sec <= ptp_sec;
          sync_ns <= ptp_ns;
          offset_q <= tod_offset;
        end else if (in_next_q) begin
          settle <= 1'b1;
          stepped <= 1'b1;
          bcd <= bcd_next;
          bcd_next <= bcd_after;
          if (last_us) begin
            track_sec <= track_sec_next;
            track_sec_next <= track_sec_plus;
            ns_lo <= '0;
            ns_hi <= NsPerUs;
            ns_hi2 <= NsPerUs + NsPerUs;
            last_us <= 1'b0;
          end else begin
            ns_lo   <= ns_hi;
            ns_hi   <= ns_hi2;
            ns_hi2  <= ns_hi2_after;
            last_us <= (ns_hi2 == NsPerSec);
          end
        end
      end

      // Seconds of the day of the PTP seconds and of the offset apart
      SYNC_BIAS: begin
        day_num <= sync_sec;
        day_rem <= '0;
        day_step <= '0;
        ns_num <= sync_ns;
        ns_rem <= '0;
        ns_step <= '0;
        ns_convert <= 1'b0;
        ns_bcd <= '0;
        ns_busy <= 1'b1;
        sync_state <= SYNC_DAY;
      end

      SYNC_DAY: begin
        day_rem  <= day_rem_step;
        day_num  <= day_num << 1;
        day_step <= day_step + 6'd1;
        if (day_step == 6'(SecW - 1)) begin
          sync_state <= SYNC_OFFSET;
        end
      end

      SYNC_OFFSET: begin
        sync_state <= SYNC_WRAP;
      end

      SYNC_WRAP: begin
        day_rem <= day_rem_wrap;
        sod_div <= sod_divisor(3'd0);
        sod_digit <= '0;
        sod_bit <= '0;
        sod_quot <= '0;
        sync_state <= SYNC_SOD;
      end

      SYNC_SOD: begin
        day_rem[16:0] <= sod_rem;
        sod_div <= sod_div >> 1;
        sod_quot <= {sod_quot[1:0], sod_take};
        sod_bit <= sod_bit + 2'd1;
        if (sod_bit == sod_last_bit(sod_digit)) begin
          sod_bcd   <= {sod_bcd[15:0], sod_quot, sod_take};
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
          bcd_step <= tod_inc({sod_bcd, day_rem[3:0], ns_bcd});
          ns_lo <= sync_ns - NsW'(ns_rem);
          track_sec <= sync_sec;
          track_sec_next <= sync_sec_plus;
          sync_state <= SYNC_LOCK;
        end
      end

      SYNC_LOCK: begin
        bcd_next <= bcd_step;
        ns_hi <= ns_lo + NsPerUs;
        ns_hi2 <= ns_lo + NsPerUs + NsPerUs;
        last_us <= (ns_lo + NsPerUs == NsPerSec);
        locked <= 1'b1;
        settle <= 1'b1;
        sync_state <= SYNC_IDLE;
      end

      default: sync_state <= SYNC_IDLE;
    endcase

    // Microsecond digits, in parallel with the day reduction
    if (ns_busy && (sync_state != SYNC_BIAS)) begin
      ns_step <= ns_step + 5'd1;
      if (!ns_convert) begin
        if (ns_trial >= (NsRemW + 1)'(NsPerUs)) begin
          ns_rem <= NsRemW'(ns_trial - (NsRemW + 1)'(NsPerUs));
        end else begin
          ns_rem <= NsRemW'(ns_trial);
        end
        us_bits <= {us_bits[UsW-2:0], ns_trial >= (NsRemW + 1)'(NsPerUs)};
        ns_num  <= ns_num << 1;
        if (ns_step == 5'(NsW - 1)) begin
          ns_step <= '0;
          ns_convert <= 1'b1;
        end
      end else begin
        ns_bcd  <= {ns_bcd_adj[22:0], us_bits[UsW-1]};
        us_bits <= us_bits << 1;
        if (ns_step == 5'(UsW - 1)) begin
          ns_busy <= 1'b0;
        end
      end
    end

    if (rst) begin
      locked <= 1'b0;
      sync_state <= SYNC_IDLE;
      ns_busy <= 1'b0;
      settle <= 1'b1;
      stepped <= 1'b0;
    end
  end
endmodule
