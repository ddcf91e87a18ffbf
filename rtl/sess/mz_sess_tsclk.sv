// TCP timestamp clock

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
  localparam int unsigned NsBits = 30;
  localparam int unsigned MinShift = 12;
  localparam int unsigned MaxShift = 40;
  localparam int unsigned TotalW = 80;
  localparam int unsigned ChunkW = 20;
  localparam int unsigned Chunks = TotalW / ChunkW;
  localparam int unsigned StepW = 13;
  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 32;
  localparam int unsigned LowW = StepW - 1;
  localparam int unsigned HighW = NsW - LowW;
  localparam logic [NsW-1:0] WrapFloor = 32'(NsPerSecond) - 32'(2 ** LowW - 1);

  typedef enum logic [2:0] {
    TS_SAMPLE,
    TS_MULTIPLY,
    TS_RESOLVE,
    TS_LOAD,
    TS_TRACK
  } ts_state_e;

  ts_state_e state;
  logic [5:0] shift_in;
  logic [5:0] shift_q;
  ptp_t ptp_q;

  // Resynchronisation
  logic [SecW-1:0] sample_sec;
  logic [SecW-1:0] sample_sec_next;
  logic [NsW-1:0] sample_ns;
  logic [HighW-1:0] sample_high_next;
  logic load_q;
  logic [TotalW-1:0] sec_shifted;
  logic [NsBits-1:0] ns_bits;
  logic [TotalW-1:0] acc_sum;
  logic [TotalW-1:0] acc_carry;
  logic [TotalW-1:0] addend;
  logic [TotalW-1:0] acc;
  logic [$clog2(NsBits)-1:0] step;
  logic [$clog2(Chunks)-1:0] chunk;
  logic chunk_carry;
  logic [MaxShift:0] mask;

  // Tracking
  logic [NsW-1:0] ns_source;
  logic [SecW-1:0] sec_prev;
  logic [SecW-1:0] sec_prev_next;
  logic [NsW-1:0] ns_prev;
  logic [HighW-1:0] ns_prev_high_next;
  logic [LowW-1:0] ns_prev_wrap;
  logic ns_prev_late;
  logic same_sec_q;
  logic next_sec_q;
  logic high_same_q;
  logic high_next_q;
  logic [LowW:0] diff_q;
  logic ns_small_q;
  logic wrap_late_q;
  logic [LowW:0] wrap_q;
  logic step_valid;
  logic step_ok;
  logic [MaxShift:0] rem;
  logic [MaxShift:0] rem_sum;
  logic [MaxShift:0] rem_same;
  logic [MaxShift:0] rem_wrap;
  logic carry_q;
  logic carry_valid;

  // Register the inputs on entry
  always_ff @(posedge clk) begin
    ptp_q <= ptp_time;
    shift_in <= (ts_shift > 32'(MaxShift)) ? 6'(MaxShift) :
        (ts_shift < 32'(MinShift)) ? 6'(MinShift) : ts_shift[5:0];
  end

  // Control
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= TS_SAMPLE;
      step_valid <= 1'b0;
      carry_valid <= 1'b0;
    end else begin
      step_valid  <= state == TS_TRACK;
      carry_valid <= step_valid && step_ok;
      case (state)
        TS_SAMPLE: state <= TS_MULTIPLY;
        TS_MULTIPLY: begin
          if (step == 5'(NsBits - 1)) begin
            state <= TS_RESOLVE;
          end
        end
        TS_RESOLVE: begin
          if (chunk == 2'(Chunks - 1)) begin
            state <= TS_LOAD;
          end
        end
        TS_LOAD:   state <= TS_TRACK;
        default: begin
          if ((step_valid && !step_ok) || shift_in != shift_q) begin
            state <= TS_SAMPLE;
            step_valid <= 1'b0;
            carry_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  // Multiply the sampled seconds by 10^9 with one carry-save step per bit
  assign addend = ns_bits[0] ? sec_shifted : '0;

  always_ff @(posedge clk) begin
    case (state)
      TS_SAMPLE: begin
        shift_q <= shift_in;
        mask <= (41'd1 << shift_in) - 1'b1;
        sample_sec <= ptp_q[TotalW-1:NsW];
        sample_ns <= ptp_q[NsW-1:0];
        sec_shifted <= TotalW'(ptp_q[TotalW-1:NsW]);
        ns_bits <= NsPerSecond;
        acc_sum <= TotalW'(ptp_q[NsW-1:0]);
        acc_carry <= '0;
        step <= '0;
        chunk <= '0;
        chunk_carry <= 1'b0;
      end
      TS_MULTIPLY: begin
        sample_sec_next <= sample_sec + 1'b1;
        sample_high_next <= sample_ns[NsW-1:LowW] + 1'b1;
        acc_sum <= acc_sum ^ acc_carry ^ addend;
        acc_carry <= ((acc_sum & acc_carry) | (acc_sum & addend) | (acc_carry & addend)) << 1;
        sec_shifted <= sec_shifted << 1;
        ns_bits <= ns_bits >> 1;
        step <= step + 1'b1;
      end
      TS_RESOLVE: begin
        // Resolve the carry-save sum one chunk a cycle, lowest first, shifting both
        // halves down and the result in from the top so that no chunk is indexed
        {chunk_carry, acc[TotalW-1-:ChunkW]} <= {1'b0, acc_sum[ChunkW-1:0]} +
            {1'b0, acc_carry[ChunkW-1:0]} + (ChunkW + 1)'(chunk_carry);
        acc[TotalW-ChunkW-1:0] <= acc[TotalW-1:ChunkW];
        acc_sum <= acc_sum >> ChunkW;
        acc_carry <= acc_carry >> ChunkW;
        chunk <= chunk + 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Nanoseconds since the last cycle, in the same or in the next second. A step
  // must stay below 2^12 ns, so each case is decided on the low 12 bits and an
  // equality of the high bits, which keeps 32-bit adders off this stage.
  // Flag the load cycle a cycle ahead, because it steers every register below
  always_ff @(posedge clk) begin
    if (rst) begin
      load_q <= 1'b0;
    end else begin
      load_q <= (state == TS_RESOLVE) && (chunk == 2'(Chunks - 1));
    end
  end

  assign ns_source = load_q ? sample_ns : ptp_q[NsW-1:0];

  // The next second is formed from the second of the cycle before, which is the same
  // unless the second changed in that cycle, and then the compare of the same second
  // decides. This keeps a 48-bit increment off the input register.
  always_ff @(posedge clk) begin
    if (load_q) begin
      sec_prev <= sample_sec;
      sec_prev_next <= sample_sec_next;
      ns_prev_high_next <= sample_high_next;
    end else begin
      sec_prev <= ptp_q[TotalW-1:NsW];
      sec_prev_next <= sec_prev + 1'b1;
      ns_prev_high_next <= ptp_q[NsW-1:LowW] + 1'b1;
    end
    ns_prev <= ns_source;
    ns_prev_wrap <= LowW'(NsPerSecond) - ns_source[LowW-1:0];
    ns_prev_late <= ns_source >= WrapFloor;
  end

  always_ff @(posedge clk) begin
    same_sec_q <= ptp_q[TotalW-1:NsW] == sec_prev;
    next_sec_q <= ptp_q[TotalW-1:NsW] == sec_prev_next;
    high_same_q <= ptp_q[NsW-1:LowW] == ns_prev[NsW-1:LowW];
    high_next_q <= ptp_q[NsW-1:LowW] == ns_prev_high_next;
    diff_q <= {1'b0, ptp_q[LowW-1:0]} - {1'b0, ns_prev[LowW-1:0]};
    ns_small_q <= ptp_q[NsW-1:LowW] == '0;
    wrap_late_q <= ns_prev_late;
    wrap_q <= {1'b0, ptp_q[LowW-1:0]} + {1'b0, ns_prev_wrap};
  end

  // Check the step against the limit of the tracker. A borrow out of the low
  // bits needs the high bits one apart, and a step into the next second needs
  // both times within 2^12 ns of the second's edge.
  always_comb begin
    step_ok = 1'b0;
    if (same_sec_q) begin
      step_ok = diff_q[LowW] ? high_next_q : high_same_q;
    end else if (next_sec_q) begin
      step_ok = ns_small_q && wrap_late_q && !wrap_q[LowW];
    end
  end

  // Count the remainder up to the next tick of the clock. A step is below one
  // tick, so at most one tick is carried per cycle. Both steps are added and
  // tested side by side, and the second decides between them at the end.
  assign rem_same = rem + (MaxShift + 1)'(diff_q[LowW-1:0]);
  assign rem_wrap = rem + (MaxShift + 1)'(wrap_q[LowW-1:0]);
  assign rem_sum  = same_sec_q ? rem_same : rem_wrap;

  always_ff @(posedge clk) begin
    if (load_q) begin
      rem <= acc[MaxShift:0] & mask;
      carry_q <= 1'b0;
    end else if (step_valid && step_ok) begin
      rem <= rem_sum & mask;
      carry_q <= same_sec_q ? ((rem_same & ~mask) != '0) : ((rem_wrap & ~mask) != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ts_clock <= '0;
    end else if (load_q) begin
      ts_clock <= 32'(acc >> shift_q);
    end else if (carry_valid && carry_q) begin
      ts_clock <= ts_clock + 1'b1;
    end
  end
endmodule
