// Fire pool checker

module mz_sess_fire_chk
  import mz_pkg::*;
  import mz_sess_pkg::*;
#(
    parameter int unsigned EntryW = $bits(tick_t)
) (
    input logic clk,
    input logic rst,
    input logic fire_take,
    input logic pool_any,
    input logic [FirePoolW-1:0] pool_pick,
    input tick_t take_tick,
    input logic [FirePoolDepth-1:0] valid,
    input logic [FirePoolDepth-1:0][FirePoolDepth-1:0] older,
    input logic [EntryW-1:0] entry[FirePoolDepth]
);
  logic [FirePoolDepth-1:0] tick_ahead;

  // Find waiting entries of the taken fire's tick that are older than it. The
  // tick is compared whole, apart from the pool's own tick numbers.
  always_comb begin
    for (int j = 0; j < FirePoolDepth; j++) begin
      tick_ahead[j] = valid[j] && (entry[j][$bits(tick_t)-1:0] == take_tick) &&
          (pool_any ? (older[j][pool_pick] && (pool_pick != FirePoolW'(j))) : 1'b1);
    end
  end

  // Fires of one tick are taken in arming order
  a_tick_order :
  assert property (@(posedge clk) disable iff (rst) fire_take |-> tick_ahead == '0)
  else $error("mz_sess_fire: a fire is taken ahead of an older fire of its tick");
endmodule

bind mz_sess_fire mz_sess_fire_chk #(
    .EntryW($bits(entry[0]))
) u_mz_sess_fire_chk (
    .clk(clk),
    .rst(rst),
    .fire_take(fire_take),
    .pool_any(pool_any),
    .pool_pick(pool_pick),
    .take_tick(fire_req.tick),
    .valid(valid),
    .older(older),
    .entry(entry)
);
