// Event stream
interface mz_tb_evt_if (
    input logic clk,
    input logic rst
);
  logic [127:0] tdata;
  logic [ 15:0] tkeep;
  logic         tlast;
  logic         tvalid;
  logic         tready;

  // Hold an event beat until it is taken
  property p_hold_beat;
    @(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tkeep
    ) && $stable(
        tlast
    );
  endproperty
  a_hold_beat :
  assert property (p_hold_beat)
  else $error("event beat changed or dropped before tready");
endinterface
