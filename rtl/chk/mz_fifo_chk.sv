// FIFO checker

module mz_fifo_chk #(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full,
    input logic [CountW-1:0] count
);
  // Flag misuse and bookkeeping faults
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) full |-> !push || pop)
  else $error("mz_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst) empty |-> !pop)
  else $error("mz_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= CountW'(Depth))
  else $error("mz_fifo: count out of range");
endmodule

bind mz_fifo mz_fifo_chk #(
    .Depth(Depth)
) u_mz_fifo_chk (
    .clk  (clk),
    .rst  (rst),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
