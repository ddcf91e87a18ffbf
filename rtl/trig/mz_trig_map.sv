// Trigger location map

module mz_trig_map
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic we,
    input logic [TrgIdxW-1:0] waddr,
    input locmap_t wdata,
    input logic re,
    input logic [TrgIdxW-1:0] raddr,
    output locmap_t rdata
);
  localparam int unsigned MapW = $bits(locmap_t);

  logic we_q;
  logic [TrgIdxW-1:0] waddr_q;
  locmap_t wdata_q;
  logic [MapW-1:0] raw;

  assign rdata = locmap_t'(raw);

  mz_ram_1r1w #(
      .Depth(CfgTriggers),
      .Width(MapW)
  ) u_ram (
      .clk(clk),
      .we(we_q),
      .waddr(waddr_q),
      .wdata(wdata_q),
      .re(re),
      .raddr(raddr),
      .rdata(raw)
  );

  // Register map writes, because the address fans out to every macro. A
  // lookup comes at least two cycles after the last write, so it sees it.
  always_ff @(posedge clk) begin
    if (rst) begin
      we_q <= 1'b0;
    end else begin
      we_q <= we;
    end
  end

  always_ff @(posedge clk) begin
    waddr_q <= waddr;
    wdata_q <= wdata;
  end
endmodule
