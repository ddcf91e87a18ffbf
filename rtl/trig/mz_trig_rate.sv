// Session generations, rate limits and kill

module mz_trig_rate
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,

    // Install and handback broadcast
    input logic install_valid,
    input sid_t install_sid,
    input gen_t install_gen,
    input logic install_active,
    input logic [15:0] install_rate_burst,
    input logic [15:0] install_rate_period,

    // Registers
    input logic kill_all,
    input logic [CfgSessions-1:0] kill_sess,
    input logic [15:0] timer_tick,

    // Entries made and freed
    input logic alloc_en,
    input sid_t alloc_sid,
    input gen_t alloc_gen,
    input logic free_en,
    input sid_t free_sid,
    input gen_t free_gen,

    // Refusal of the hit on the output
    input logic [SessIdxW-1:0] query_sid,
    input gen_t query_gen,
    output logic refuse,
    output refuse_reason_e reason,
    input logic consume_en,
    input sid_t consume_sid,

    output logic [CfgSessions-1:0] active,
    output gen_t [CfgSessions-1:0] cur_gen,
    // Sessions whose hits the kill or an empty bucket refuses
    output logic [CfgSessions-1:0] killed,
    output logic [CfgSessions-1:0] drained,
    output logic [CfgSessions-1:0] install_block
);
  logic [CfgSessions-1:0][UseW-1:0] cur_count;
  logic [CfgSessions-1:0][UseW-1:0] old_count;
  gen_t [CfgSessions-1:0] old_gen;

  logic [CfgSessions-1:0][15:0] burst;
  logic [CfgSessions-1:0][15:0] period;
  logic [CfgSessions-1:0][15:0] tokens;
  logic [CfgSessions-1:0][15:0] elapsed;
  logic [CfgSessions-1:0] refill;
  logic [CfgSessions-1:0] limited;
  logic [CfgSessions-1:0] empty;
  logic [CfgSessions-1:0] full;
  logic kill_all_q;
  logic [CfgSessions-1:0] kill_sess_q;
  logic [15:0] prescale;
  logic timer_pulse;
  logic [CfgSessions-1:0] rate_load;
  logic [15:0] rate_burst;
  logic [15:0] rate_period;

  logic alloc_q;
  sid_t alloc_sid_q;
  gen_t alloc_gen_q;
  logic free_q;
  sid_t free_sid_q;
  gen_t free_gen_q;
  logic [CfgSessions-1:0][1:0] cur_step;
  logic [CfgSessions-1:0][1:0] old_step;
  logic [CfgSessions-1:0] alloc_old;
  gen_t alloc_gen_step;

  logic [CfgSessions-1:0] install_here;
  gen_t install_gen_q;
  gen_t [CfgSessions-1:0] count_gen;

  // Load the generation and active flag of an install at once, as the hits
  // and the update unit read them
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (install_valid && install_sid == sid_t'(s)) begin
        active[s]  <= install_active;
        cur_gen[s] <= install_gen;
      end
    end

    if (rst) begin
      active  <= '0;
      cur_gen <= '0;
    end
  end

  // Register the install for the entry counts, which take it a cycle later
  // against their own copy of the generations, because the install arrives
  // late and reaches every session's counts
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      install_here[s] <= install_valid && install_sid == sid_t'(s);
    end
    install_gen_q <= install_gen;

    if (rst) begin
      install_here <= '0;
    end
  end

  // Register entries made and freed, which are decided deep in the update
  // unit. Each counts by its own generation, so an install between does no harm.
  always_ff @(posedge clk) begin
    if (rst) begin
      alloc_q <= 1'b0;
      free_q  <= 1'b0;
    end else begin
      alloc_q <= alloc_en;
      free_q  <= free_en;
    end
  end

  always_ff @(posedge clk) begin
    alloc_sid_q <= alloc_sid;
    alloc_gen_q <= alloc_gen;
    free_sid_q  <= free_sid;
    free_gen_q  <= free_gen;
  end

  // Classify each change as one small signed step per session. An install in
  // the same cycle sets the generation that the step is counted against.
  always_ff @(posedge clk) begin
    alloc_gen_step <= alloc_gen_q;
    for (int s = 0; s < CfgSessions; s++) begin
      logic alloc_here;
      logic free_here;
      gen_t counted_gen;
      logic [1:0] cur_next;
      logic [1:0] old_next;
      counted_gen = count_gen[s];
      if (install_here[s]) begin
        counted_gen = install_gen_q;
      end
      alloc_here = alloc_q && alloc_sid_q == sid_t'(s);
      free_here  = free_q && free_sid_q == sid_t'(s);
      cur_next   = {1'b0, alloc_here && alloc_gen_q == counted_gen};
      old_next   = {1'b0, alloc_here && alloc_gen_q != counted_gen};
      if (free_here && free_gen_q == counted_gen) begin
        cur_next = cur_next - 1'b1;
      end
      if (free_here && free_gen_q != counted_gen) begin
        old_next = old_next - 1'b1;
      end
      cur_step[s]  <= cur_next;
      old_step[s]  <= old_next;
      alloc_old[s] <= alloc_here && alloc_gen_q != counted_gen;
    end

    if (rst) begin
      cur_step  <= '0;
      old_step  <= '0;
      alloc_old <= '0;
    end
  end

  // Whether a count is zero after a signed two-bit step, without the adder
  function automatic logic zero_after(input logic [UseW-1:0] count, input logic [1:0] step);
    unique case (step)
      2'b00:   return count == '0;
      2'b01:   return count == '1;
      2'b10:   return count == UseW'(2);
      default: return count == UseW'(1);
    endcase
  endfunction

  // Count live entries by generation. An install adds the stepped current
  // count to the stepped older one. The zero tests come from the counts and
  // steps, so they do not wait for the step adders.
  // Both outcomes of an install are formed from registers, and the install's
  // generation test only picks one, because the install arrives late.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      logic [UseW-1:0] cur;
      logic [UseW-1:0] old;
      logic [UseW-1:0] merged;
      gen_t oldest;
      gen_t merged_oldest;
      logic cur_live;
      cur = cur_count[s] + {{(UseW - 2) {cur_step[s][1]}}, cur_step[s]};
      old = old_count[s] + {{(UseW - 2) {old_step[s][1]}}, old_step[s]};
      merged = old + cur;
      cur_live = !zero_after(cur_count[s], cur_step[s]);
      oldest = old_gen[s];
      if (old_count[s] == '0 && alloc_old[s]) begin
        oldest = alloc_gen_step;
      end
      merged_oldest = zero_after(old_count[s], old_step[s]) ? count_gen[s] : oldest;
      if (install_here[s]) begin
        if (install_gen_q != count_gen[s]) begin
          if (cur_live) begin
            oldest = merged_oldest;
            old = merged;
            cur = '0;
          end
          count_gen[s] <= install_gen_q;
        end
      end
      cur_count[s] <= cur;
      old_count[s] <= old;
      old_gen[s]   <= oldest;
    end

    if (rst) begin
      count_gen <= '0;
      cur_count <= '0;
      old_count <= '0;
      old_gen   <= '0;
    end
  end

  // Block an install that would reuse the oldest live generation
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      install_block[s] = (old_count[s] != '0) && (old_gen[s] == count_gen[s] + 1'b1);
    end
  end

  // Divide the clock into timer ticks
  always_ff @(posedge clk) begin
    if (rst) begin
      prescale <= '0;
      timer_pulse <= 1'b0;
    end else begin
      timer_pulse <= 1'b0;
      if (prescale + 1'b1 >= timer_tick) begin
        prescale <= '0;
        timer_pulse <= 1'b1;
      end else begin
        prescale <= prescale + 1'b1;
      end
    end
  end

  // Register the rate settings of an install, a cycle ahead of their load
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      rate_load[s] <= install_valid && install_active && install_sid == sid_t'(s);
    end
    rate_burst  <= install_rate_burst;
    rate_period <= install_rate_period;

    if (rst) begin
      rate_load <= '0;
    end
  end

  // Count timer ticks to the next token, then add it a cycle later. The
  // install loads every field of the bucket, so only refill is reset.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      logic [15:0] level;
      logic up;
      logic down;
      refill[s] <= 1'b0;
      if (timer_pulse && burst[s] != '0) begin
        if (elapsed[s] + 1'b1 >= period[s]) begin
          elapsed[s] <= '0;
          refill[s]  <= 1'b1;
        end else begin
          elapsed[s] <= elapsed[s] + 1'b1;
        end
      end
      // Add a token and take one. The sums are formed ahead and the take,
      // which comes late, picks one. The flags mirror the compares of the
      // count, so neither the refusal nor the step waits for a 16-bit compare.
      up = refill[s] && !full[s];
      down = consume_en && consume_sid == sid_t'(s) && !empty[s];
      level = down ? (up ? tokens[s] : tokens[s] - 16'd1) : (up ? tokens[s] + 16'd1 : tokens[s]);
      empty[s] <= tokens[s] == '0;
      if (up && !down) begin
        empty[s] <= tokens[s] == '1;
        full[s]  <= tokens[s] == burst[s] - 16'd1;
      end else if (down && !up) begin
        empty[s] <= tokens[s] == 16'd1;
        full[s]  <= tokens[s] == burst[s] + 16'd1;
      end
      tokens[s] <= level;
      if (rate_load[s]) begin
        burst[s]   <= rate_burst;
        period[s]  <= rate_period;
        tokens[s]  <= rate_burst;
        elapsed[s] <= '0;
        limited[s] <= rate_burst != '0;
        empty[s]   <= rate_burst == '0;
        full[s]    <= 1'b1;
      end
    end

    if (rst) begin
      refill <= '0;
    end
  end

  // Register the kill switch, which comes from the register file
  always_ff @(posedge clk) begin
    if (rst) begin
      kill_all_q  <= 1'b0;
      kill_sess_q <= '0;
    end else begin
      kill_all_q  <= kill_all;
      kill_sess_q <= kill_sess;
    end
  end

  assign killed  = {CfgSessions{kill_all_q}} | kill_sess_q;
  assign drained = limited & empty;

  // Decide the refusal of one hit
  always_comb begin
    refuse = 1'b1;
    reason = RSN_SESSION;
    if (active[query_sid] && query_gen == cur_gen[query_sid]) begin
      if (kill_all_q || kill_sess_q[query_sid]) begin
        reason = RSN_KILL;
      end else if (limited[query_sid] && empty[query_sid]) begin
        reason = RSN_RATE;
      end else begin
        refuse = 1'b0;
      end
    end
  end

endmodule
