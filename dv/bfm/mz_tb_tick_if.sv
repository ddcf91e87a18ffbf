// Feed tick stream
interface mz_tb_tick_if (
    input logic clk,
    input logic rst
);
  logic [127:0] tdata;
  logic         tlast;
  logic         tvalid;
  logic         tready;

  // Hold a tick beat until it is taken
  property p_hold_beat;
    @(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty
  a_hold_beat :
  assert property (p_hold_beat)
  else $error("tick beat changed before tready");
endinterface
