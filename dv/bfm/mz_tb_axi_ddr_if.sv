// DDR port
interface mz_tb_axi_ddr_if (
    input logic clk,
    input logic rst
);
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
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
  logic [ 39:0] araddr;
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

  // Hold requests until they are taken
  property p_hold_aw;
    @(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
        awid
    ) && $stable(
        awaddr
    ) && $stable(
        awlen
    ) && $stable(
        awsize
    ) && $stable(
        awburst
    );
  endproperty
  a_hold_aw :
  assert property (p_hold_aw)
  else $error("DDR AW request dropped before awready");

  property p_hold_w;
    @(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
        wdata
    ) && $stable(
        wstrb
    ) && $stable(
        wlast
    );
  endproperty
  a_hold_w :
  assert property (p_hold_w)
  else $error("DDR W beat dropped before wready");

  property p_hold_ar;
    @(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
        arid
    ) && $stable(
        araddr
    ) && $stable(
        arlen
    ) && $stable(
        arsize
    ) && $stable(
        arburst
    );
  endproperty
  a_hold_ar :
  assert property (p_hold_ar)
  else $error("DDR AR request dropped before arready");
endinterface
