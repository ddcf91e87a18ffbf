// Ring manager checker

module mz_rtx_chk
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic ring_wr_valid,
    input logic ring_wr_ready,

    input logic awvalid,
    input logic awready,
    input logic [DdrAddrW-1:0] awaddr,
    input logic [7:0] awlen,
    input logic wvalid,
    input logic wready,
    input logic [DdrDataW-1:0] wdata,
    input logic [DdrDataW/8-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic arvalid,
    input logic arready,
    input logic [DdrAddrW-1:0] araddr,
    input logic [7:0] arlen,
    input logic rvalid,
    input logic rready,
    input logic rlast,

    input seq_t wt_gap
);
  // Payload copies are never refused: the frame builder checked room first
  a_ring_wr_accepted :
  assert property (@(posedge clk) disable iff (rst) ring_wr_valid |-> ring_wr_ready)
  else $error("mz_rtx: ring write refused inside a frame");

  // AXI sources hold their requests
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("mz_rtx: AW changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("mz_rtx: W changed before wready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ))
  else $error("mz_rtx: AR changed before arready");

  // No burst crosses a 4 KiB boundary
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst)
      awvalid |-> ({1'b0, awaddr[11:4]} + {1'b0, awlen}) < 9'd256)
  else $error("mz_rtx: write burst crosses 4 KiB");

  a_ar_page :
  assert property (@(posedge clk) disable iff (rst)
      arvalid |-> ({1'b0, araddr[11:4]} + {1'b0, arlen}) < 9'd256)
  else $error("mz_rtx: read burst crosses 4 KiB");

  // A resend read starts only once DDR has acknowledged every write of it
  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> !wt_gap[SeqW-1])
  else $error("mz_rtx: resend read before its write response");

  // Count outstanding bursts in both directions
  logic [5:0] w_outstanding;
  logic [5:0] r_outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_outstanding <= '0;
      r_outstanding <= '0;
    end else begin
      w_outstanding <= w_outstanding + 6'(awvalid && awready) - 6'(bvalid && bready);
      r_outstanding <= r_outstanding + 6'(arvalid && arready) - 6'(rvalid && rready && rlast);
    end
  end

  a_w_limit :
  assert property (@(posedge clk) disable iff (rst) w_outstanding <= 6'd16)
  else $error("mz_rtx: more than 16 writes outstanding");

  a_r_limit :
  assert property (@(posedge clk) disable iff (rst) r_outstanding <= 6'd16)
  else $error("mz_rtx: more than 16 reads outstanding");
endmodule

bind mz_rtx mz_rtx_chk u_mz_rtx_chk (
    .clk(clk),
    .rst(rst),
    .ring_wr_valid(ring_wr.valid),
    .ring_wr_ready(ring_wr.ready),
    .awvalid(ddr.awvalid),
    .awready(ddr.awready),
    .awaddr(ddr.awaddr),
    .awlen(ddr.awlen),
    .wvalid(ddr.wvalid),
    .wready(ddr.wready),
    .wdata(ddr.wdata),
    .wstrb(ddr.wstrb),
    .wlast(ddr.wlast),
    .bvalid(ddr.bvalid),
    .bready(ddr.bready),
    .arvalid(ddr.arvalid),
    .arready(ddr.arready),
    .araddr(ddr.araddr),
    .arlen(ddr.arlen),
    .rvalid(ddr.rvalid),
    .rready(ddr.rready),
    .rlast(ddr.rlast),
    .wt_gap(u_rd.wt_gap)
);
