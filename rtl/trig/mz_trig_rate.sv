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
  logic [15:0] prescale;
  logic timer_pulse;

  logic alloc_q;
  sid_t alloc_sid_q;
  gen_t alloc_gen_q;
  logic free_q;
  sid_t free_sid_q;
  gen_t free_gen_q;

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

  // Count live entries by generation. Both counts take their changes as one
  // small signed step, and an install adds the stepped current count to the
  // stepped older one, so no two adders are chained.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      logic alloc_here;
      logic free_here;
      logic [1:0] cur_step;
      logic [1:0] old_step;
      logic [UseW-1:0] cur;
      logic [UseW-1:0] old;
      gen_t oldest;
      alloc_here = alloc_q && alloc_sid_q == sid_t'(s);
      free_here  = free_q && free_sid_q == sid_t'(s);
      cur_step   = {1'b0, alloc_here && alloc_gen_q == cur_gen[s]};
      old_step   = {1'b0, alloc_here && alloc_gen_q != cur_gen[s]};
      if (free_here && free_gen_q == cur_gen[s]) begin
        cur_step = cur_step - 1'b1;
      end
      if (free_here && free_gen_q != cur_gen[s]) begin
        old_step = old_step - 1'b1;
      end
      cur = cur_count[s] + {{(UseW - 2) {cur_step[1]}}, cur_step};
      old = old_count[s] + {{(UseW - 2) {old_step[1]}}, old_step};
      oldest = old_gen[s];
      if (old_count[s] == '0 && alloc_here && alloc_gen_q != cur_gen[s]) begin
        oldest = alloc_gen_q;
      end
      if (install_valid && install_sid == sid_t'(s)) begin
        active[s] <= install_active;
        if (install_gen != cur_gen[s]) begin
          if (cur != '0) begin
            if (old == '0) begin
              oldest = cur_gen[s];
            end
            old = old + cur;
            cur = '0;
          end
          cur_gen[s] <= install_gen;
        end
      end
      cur_count[s] <= cur;
      old_count[s] <= old;
      old_gen[s]   <= oldest;
    end

    if (rst) begin
      active <= '0;
      cur_gen <= '0;
      cur_count <= '0;
      old_count <= '0;
      old_gen <= '0;
    end
  end

  // Block an install that would reuse the oldest live generation
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      install_block[s] = (old_count[s] != '0) && (old_gen[s] == cur_gen[s] + 1'b1);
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

  // Count timer ticks to the next token, then add it a cycle later
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      logic [15:0] level;
      refill[s] <= 1'b0;
      if (timer_pulse && burst[s] != '0) begin
        if (elapsed[s] + 1'b1 >= period[s]) begin
          elapsed[s] <= '0;
          refill[s]  <= 1'b1;
        end else begin
          elapsed[s] <= elapsed[s] + 1'b1;
        end
      end
      level = tokens[s];
      if (refill[s] && tokens[s] != burst[s]) begin
        level = tokens[s] + 1'b1;
      end
      if (consume_en && consume_sid == sid_t'(s) && tokens[s] != '0) begin
        level = level - 1'b1;
      end
      tokens[s] <= level;
      if (install_valid && install_active && install_sid == sid_t'(s)) begin
        burst[s]   <= install_rate_burst;
        period[s]  <= install_rate_period;
        tokens[s]  <= install_rate_burst;
        elapsed[s] <= '0;
      end
    end

    if (rst) begin
      burst   <= '0;
      period  <= '0;
      tokens  <= '0;
      elapsed <= '0;
      refill  <= '0;
    end
  end

  // Decide the refusal of one hit
  always_comb begin
    refuse = 1'b1;
    reason = RSN_SESSION;
    if (active[query_sid] && query_gen == cur_gen[query_sid]) begin
      if (kill_all || kill_sess[query_sid]) begin
        reason = RSN_KILL;
      end else if (burst[query_sid] != '0 && tokens[query_sid] == '0) begin
        reason = RSN_RATE;
      end else begin
        refuse = 1'b0;
      end
    end
  end

endmodule
