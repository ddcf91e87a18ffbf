// Timer tick and session sweep

module mz_tmr_sweep
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic run,
    input logic [15:0] timer_tick,
    output tmr_time_t now,
    output logic visit_valid,
    output sid_t visit_sid,
    input logic visit_take
);
  localparam int unsigned Sessions = CfgSessions;

  logic [15:0] cycle_count;
  logic [15:0] period_last;
  logic period_short;
  logic tick;
  logic pending;

  // Count cycles to the next tick; a period of 0 or 1 ticks every cycle
  always_ff @(posedge clk) begin
    period_last  <= timer_tick - 16'd1;
    period_short <= timer_tick <= 16'd1;
  end

  assign tick = (cycle_count >= period_last) || period_short;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle_count <= '0;
    end else if (tick) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // Advance the time a cycle after the tick, so the compare and the
  // increment take a stage each
  logic tick_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_q <= 1'b0;
      now <= '0;
    end else begin
      tick_q <= tick;
      if (tick_q) begin
        now <= now + 1'b1;
      end
    end
  end

  // Visit every session once after each tick; a tick during a sweep starts
  // another sweep when this one ends
  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
      visit_valid <= 1'b0;
      visit_sid <= '0;
    end else begin
      if (!visit_valid && pending && run) begin
        pending <= tick;
        visit_valid <= 1'b1;
        visit_sid <= '0;
      end else begin
        if (tick) begin
          pending <= 1'b1;
        end
        if (visit_valid && visit_take && visit_sid == sid_t'(Sessions - 1)) begin
          visit_valid <= 1'b0;
        end else if (visit_valid && visit_take) begin
          visit_sid <= visit_sid + 1'b1;
        end
      end
    end
  end
endmodule
