// Top-level testbench

module tb_top;
  logic clk;
  logic rst;
  logic [79:0] ptp_time;
  logic irq;

  mz_tb_axil_if lite (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_axi_host_if win (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_evt_if evt (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_tick_if tick (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_axis_tx_if tx (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_axis_rx_if rx (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_axi_ddr_if ddr (
      .clk(clk),
      .rst(rst)
  );
  mz_tb_ctl_if ctl (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .irq(irq)
  );

  // Clock, two time units a cycle
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Hold the checkers off until the registered reset reaches the units. The
  // units see the reset port one edge late, so the first edge would judge the
  // power-up state.
  initial begin
    $assertoff;
    repeat (3) @(posedge clk);
    $asserton;
  end

  mz_top dut (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .irq(irq),
      .s_axil_awaddr(lite.awaddr),
      .s_axil_awvalid(lite.awvalid),
      .s_axil_awready(lite.awready),
      .s_axil_wdata(lite.wdata),
      .s_axil_wstrb(lite.wstrb),
      .s_axil_wvalid(lite.wvalid),
      .s_axil_wready(lite.wready),
      .s_axil_bresp(lite.bresp),
      .s_axil_bvalid(lite.bvalid),
      .s_axil_bready(lite.bready),
      .s_axil_araddr(lite.araddr),
      .s_axil_arvalid(lite.arvalid),
      .s_axil_arready(lite.arready),
      .s_axil_rdata(lite.rdata),
      .s_axil_rresp(lite.rresp),
      .s_axil_rvalid(lite.rvalid),
      .s_axil_rready(lite.rready),
      .s_axi_awid(win.awid),
      .s_axi_awaddr(win.awaddr),
      .s_axi_awlen(win.awlen),
      .s_axi_awsize(win.awsize),
      .s_axi_awburst(win.awburst),
      .s_axi_awvalid(win.awvalid),
      .s_axi_awready(win.awready),
      .s_axi_wdata(win.wdata),
      .s_axi_wstrb(win.wstrb),
      .s_axi_wlast(win.wlast),
      .s_axi_wvalid(win.wvalid),
      .s_axi_wready(win.wready),
      .s_axi_bid(win.bid),
      .s_axi_bresp(win.bresp),
      .s_axi_bvalid(win.bvalid),
      .s_axi_bready(win.bready),
      .s_axi_arid(win.arid),
      .s_axi_araddr(win.araddr),
      .s_axi_arlen(win.arlen),
      .s_axi_arsize(win.arsize),
      .s_axi_arburst(win.arburst),
      .s_axi_arvalid(win.arvalid),
      .s_axi_arready(win.arready),
      .s_axi_rid(win.rid),
      .s_axi_rdata(win.rdata),
      .s_axi_rresp(win.rresp),
      .s_axi_rlast(win.rlast),
      .s_axi_rvalid(win.rvalid),
      .s_axi_rready(win.rready),
      .m_axis_evt_tdata(evt.tdata),
      .m_axis_evt_tkeep(evt.tkeep),
      .m_axis_evt_tlast(evt.tlast),
      .m_axis_evt_tvalid(evt.tvalid),
      .m_axis_evt_tready(evt.tready),
      .s_axis_tick_tdata(tick.tdata),
      .s_axis_tick_tlast(tick.tlast),
      .s_axis_tick_tvalid(tick.tvalid),
      .s_axis_tick_tready(tick.tready),
      .m_axis_tx_tdata(tx.tdata),
      .m_axis_tx_tkeep(tx.tkeep),
      .m_axis_tx_tlast(tx.tlast),
      .m_axis_tx_tuser(tx.tuser),
      .m_axis_tx_tvalid(tx.tvalid),
      .m_axis_tx_tready(tx.tready),
      .s_axis_rx_tdata(rx.tdata),
      .s_axis_rx_tkeep(rx.tkeep),
      .s_axis_rx_tlast(rx.tlast),
      .s_axis_rx_tuser(rx.tuser),
      .s_axis_rx_tvalid(rx.tvalid),
      .m_axi_ddr_awid(ddr.awid),
      .m_axi_ddr_awaddr(ddr.awaddr),
      .m_axi_ddr_awlen(ddr.awlen),
      .m_axi_ddr_awsize(ddr.awsize),
      .m_axi_ddr_awburst(ddr.awburst),
      .m_axi_ddr_awvalid(ddr.awvalid),
      .m_axi_ddr_awready(ddr.awready),
      .m_axi_ddr_wdata(ddr.wdata),
      .m_axi_ddr_wstrb(ddr.wstrb),
      .m_axi_ddr_wlast(ddr.wlast),
      .m_axi_ddr_wvalid(ddr.wvalid),
      .m_axi_ddr_wready(ddr.wready),
      .m_axi_ddr_bid(ddr.bid),
      .m_axi_ddr_bresp(ddr.bresp),
      .m_axi_ddr_bvalid(ddr.bvalid),
      .m_axi_ddr_bready(ddr.bready),
      .m_axi_ddr_arid(ddr.arid),
      .m_axi_ddr_araddr(ddr.araddr),
      .m_axi_ddr_arlen(ddr.arlen),
      .m_axi_ddr_arsize(ddr.arsize),
      .m_axi_ddr_arburst(ddr.arburst),
      .m_axi_ddr_arvalid(ddr.arvalid),
      .m_axi_ddr_arready(ddr.arready),
      .m_axi_ddr_rid(ddr.rid),
      .m_axi_ddr_rdata(ddr.rdata),
      .m_axi_ddr_rresp(ddr.rresp),
      .m_axi_ddr_rlast(ddr.rlast),
      .m_axi_ddr_rvalid(ddr.rvalid),
      .m_axi_ddr_rready(ddr.rready)
  );

  // Cover points at the ports
  mz_tb_cov u_cov (
      .clk(clk),
      .rst(rst),
      .evt_tdata(evt.tdata),
      .evt_tlast(evt.tlast),
      .evt_tvalid(evt.tvalid),
      .evt_tready(evt.tready),
      .tx_tlast(tx.tlast),
      .tx_tuser(tx.tuser),
      .tx_tvalid(tx.tvalid),
      .tx_tready(tx.tready)
  );

  // Run the test named by +TEST
  initial begin
    mz_tb_pkg::mz_tb_env env;
    mz_tb_pkg::mz_test test;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "fire_basic";
    env  = new(lite, win, evt, tick, tx, rx, ddr, ctl);
    test = mz_tb_pkg::mz_make_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.execute();
    $finish;
  end
endmodule
