// Register port
interface mz_tb_axil_if (
    input logic clk,
    input logic rst
);
  logic [11:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [11:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;

  // Hold responses until they are taken
  property p_hold_b;
    @(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(
        bresp
    );
  endproperty
  a_hold_b :
  assert property (p_hold_b)
  else $error("AXI4-Lite B response dropped before bready");

  property p_hold_r;
    @(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
        rdata
    ) && $stable(
        rresp
    );
  endproperty
  a_hold_r :
  assert property (p_hold_r)
  else $error("AXI4-Lite R response dropped before rready");
endinterface
