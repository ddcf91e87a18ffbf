// Command window
interface mz_tb_axi_host_if (
    input logic clk,
    input logic rst
);
  logic [  3:0] awid;
  logic [ 19:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 19:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  // Hold responses until they are taken
  property p_hold_b;
    @(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(
        bid
    ) && $stable(
        bresp
    );
  endproperty
  a_hold_b :
  assert property (p_hold_b)
  else $error("command window B response dropped before bready");

  property p_hold_r;
    @(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
        rid
    ) && $stable(
        rdata
    ) && $stable(
        rresp
    ) && $stable(
        rlast
    );
  endproperty
  a_hold_r :
  assert property (p_hold_r)
  else $error("command window R beat dropped before rready");
endinterface
