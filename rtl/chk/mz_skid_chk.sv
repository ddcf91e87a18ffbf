// Register slice checker

module mz_skid_chk #(
    parameter int unsigned Width = 32
) (
    input logic clk,
    input logic rst,
    input logic out_valid,
    input logic out_ready,
    input logic [Width-1:0] out_data
);
  // Hold a stalled output
  a_hold_valid :
  assert property (@(posedge clk) disable iff (rst) out_valid && !out_ready |=> out_valid)
  else $error("mz_skid: valid dropped while stalled");

  a_hold_data :
  assert property (@(posedge clk) disable iff (rst) out_valid && !out_ready |=> $stable(out_data))
  else $error("mz_skid: data changed while stalled");
endmodule

bind mz_skid mz_skid_chk #(
    .Width(Width)
) u_mz_skid_chk (
    .clk(clk),
    .rst(rst),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
