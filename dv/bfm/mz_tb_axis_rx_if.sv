// MAC receive stream
interface mz_tb_axis_rx_if (
    input logic clk,
    input logic rst
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tuser;
  logic        tvalid;
endinterface
