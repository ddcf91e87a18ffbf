// Valid/ready handshake checker, bound by each unit's checker to its channels

module mz_hs_chk #(
    parameter int unsigned Width = 1,
    parameter string Name = "channel"
) (
    input logic clk,
    input logic rst,
    input logic valid,
    input logic ready,
    input logic [Width-1:0] data
);
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> valid)
  else $error("%s: valid dropped before ready", Name);

  a_data_held :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> $stable(data))
  else $error("%s: payload changed before ready", Name);

  a_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(valid))
  else $error("%s: valid unknown", Name);
endmodule
