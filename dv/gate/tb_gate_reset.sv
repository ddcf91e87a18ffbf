// Gate-level reset from unknown state

module tb_gate_reset;
  import mz_pkg::*;

  // Cycles of reset, and cycles watched after it. The watch covers the
  // initialization sweep of the specification, at most 4,200 cycles.
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchCycles = 4400;

  logic clk;
  logic rst;
  logic [PtpW-1:0] ptp_time;
  logic irq;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;

  logic s_axi_awready;
  logic s_axi_wready;
  logic [AxiIdW-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [AxiIdW-1:0] s_axi_rid;
  logic [AxiDataW-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;

  logic [EvtDataW-1:0] m_axis_evt_tdata;
  logic [EvtDataW/8-1:0] m_axis_evt_tkeep;
  logic m_axis_evt_tlast;
  logic m_axis_evt_tvalid;

  logic s_axis_tick_tready;

  logic [MacDataW-1:0] m_axis_tx_tdata;
  logic [MacDataW/8-1:0] m_axis_tx_tkeep;
  logic m_axis_tx_tlast;
  logic m_axis_tx_tuser;
  logic m_axis_tx_tvalid;

  logic [DdrIdW-1:0] m_axi_ddr_awid;
  logic [DdrAddrW-1:0] m_axi_ddr_awaddr;
  logic [7:0] m_axi_ddr_awlen;
  logic [2:0] m_axi_ddr_awsize;
  logic [1:0] m_axi_ddr_awburst;
  logic m_axi_ddr_awvalid;
  logic [DdrDataW-1:0] m_axi_ddr_wdata;
  logic [DdrDataW/8-1:0] m_axi_ddr_wstrb;
  logic m_axi_ddr_wlast;
  logic m_axi_ddr_wvalid;
  logic m_axi_ddr_bready;
  logic [DdrIdW-1:0] m_axi_ddr_arid;
  logic [DdrAddrW-1:0] m_axi_ddr_araddr;
  logic [7:0] m_axi_ddr_arlen;
  logic [2:0] m_axi_ddr_arsize;
  logic [1:0] m_axi_ddr_arburst;
  logic m_axi_ddr_arvalid;
  logic m_axi_ddr_rready;

  // Control outputs, in the order of the names below
  localparam int unsigned ControlCount = 22;
  localparam string ControlNames[ControlCount] = '{
      "irq",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_bvalid",
      "s_axi_arready",
      "s_axi_rlast",
      "s_axi_rvalid",
      "m_axis_evt_tlast",
      "m_axis_evt_tvalid",
      "s_axis_tick_tready",
      "m_axis_tx_tlast",
      "m_axis_tx_tvalid",
      "m_axi_ddr_awvalid",
      "m_axi_ddr_wlast",
      "m_axi_ddr_wvalid",
      "m_axi_ddr_bready",
      "m_axi_ddr_arvalid"
  };
  logic [ControlCount-1:0] control;
  assign control = {
    m_axi_ddr_arvalid,
    m_axi_ddr_bready,
    m_axi_ddr_wvalid,
    m_axi_ddr_wlast,
    m_axi_ddr_awvalid,
    m_axis_tx_tvalid,
    m_axis_tx_tlast,
    s_axis_tick_tready,
    m_axis_evt_tvalid,
    m_axis_evt_tlast,
    s_axi_rvalid,
    s_axi_rlast,
    s_axi_arready,
    s_axi_bvalid,
    s_axi_wready,
    s_axi_awready,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    irq
  };

  // Valid outputs, which must be low in reset
  logic [8:0] valid_outputs;
  assign valid_outputs = {
    s_axil_bvalid,
    s_axil_rvalid,
    s_axi_bvalid,
    s_axi_rvalid,
    m_axis_evt_tvalid,
    m_axis_tx_tvalid,
    m_axi_ddr_awvalid,
    m_axi_ddr_wvalid,
    m_axi_ddr_arvalid
  };

  mz_top dut (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .irq(irq),
      .s_axil_awaddr('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axi_awid('0),
      .s_axi_awaddr('0),
      .s_axi_awlen('0),
      .s_axi_awsize('0),
      .s_axi_awburst('0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata('0),
      .s_axi_wstrb('0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(1'b1),
      .s_axi_arid('0),
      .s_axi_araddr('0),
      .s_axi_arlen('0),
      .s_axi_arsize('0),
      .s_axi_arburst('0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(1'b1),
      .m_axis_evt_tdata(m_axis_evt_tdata),
      .m_axis_evt_tkeep(m_axis_evt_tkeep),
      .m_axis_evt_tlast(m_axis_evt_tlast),
      .m_axis_evt_tvalid(m_axis_evt_tvalid),
      .m_axis_evt_tready(1'b1),
      .s_axis_tick_tdata('0),
      .s_axis_tick_tlast(1'b0),
      .s_axis_tick_tvalid(1'b0),
      .s_axis_tick_tready(s_axis_tick_tready),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .m_axis_tx_tuser(m_axis_tx_tuser),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(1'b1),
      .s_axis_rx_tdata('0),
      .s_axis_rx_tkeep('0),
      .s_axis_rx_tlast(1'b0),
      .s_axis_rx_tuser(1'b0),
      .s_axis_rx_tvalid(1'b0),
      .m_axi_ddr_awid(m_axi_ddr_awid),
      .m_axi_ddr_awaddr(m_axi_ddr_awaddr),
      .m_axi_ddr_awlen(m_axi_ddr_awlen),
      .m_axi_ddr_awsize(m_axi_ddr_awsize),
      .m_axi_ddr_awburst(m_axi_ddr_awburst),
      .m_axi_ddr_awvalid(m_axi_ddr_awvalid),
      .m_axi_ddr_awready(1'b0),
      .m_axi_ddr_wdata(m_axi_ddr_wdata),
      .m_axi_ddr_wstrb(m_axi_ddr_wstrb),
      .m_axi_ddr_wlast(m_axi_ddr_wlast),
      .m_axi_ddr_wvalid(m_axi_ddr_wvalid),
      .m_axi_ddr_wready(1'b0),
      .m_axi_ddr_bid('0),
      .m_axi_ddr_bresp('0),
      .m_axi_ddr_bvalid(1'b0),
      .m_axi_ddr_bready(m_axi_ddr_bready),
      .m_axi_ddr_arid(m_axi_ddr_arid),
      .m_axi_ddr_araddr(m_axi_ddr_araddr),
      .m_axi_ddr_arlen(m_axi_ddr_arlen),
      .m_axi_ddr_arsize(m_axi_ddr_arsize),
      .m_axi_ddr_arburst(m_axi_ddr_arburst),
      .m_axi_ddr_arvalid(m_axi_ddr_arvalid),
      .m_axi_ddr_arready(1'b0),
      .m_axi_ddr_rid('0),
      .m_axi_ddr_rdata('0),
      .m_axi_ddr_rresp('0),
      .m_axi_ddr_rlast(1'b0),
      .m_axi_ddr_rvalid(1'b0),
      .m_axi_ddr_rready(m_axi_ddr_rready)
  );

  // Clock, two time units a cycle
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Count unknown control outputs, and report each one the first time in a phase
  logic [ControlCount-1:0] reported;
  int unsigned unknown_cycles[ControlCount];

  function automatic int unsigned check_known(string phase, int unsigned cycle);
    int unsigned count = 0;
    for (int unsigned index = 0; index < ControlCount; index++) begin
      if ($isunknown(control[index])) begin
        if (!reported[index]) begin
          $error("%s, cycle %0d: %s is %b", phase, cycle, ControlNames[index], control[index]);
          reported[index] = 1'b1;
        end
        unknown_cycles[index]++;
        count++;
      end
    end
    return count;
  endfunction

  initial begin
    static int unsigned errors = 0;
    ptp_time = '0;
    reported = '0;
    foreach (unknown_cycles[index]) unknown_cycles[index] = 0;

    // Hold reset from an unknown start. The engine is in reset from the
    // second edge on, so outputs are judged from the third.
    rst = 1'b1;
    $display("gate reset: reset held for %0d cycles", ResetCycles);
    repeat (2) @(posedge clk);
    for (int unsigned cycle = 2; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      errors += check_known("in reset", cycle);
      if (valid_outputs !== '0) begin
        $error("in reset, cycle %0d: valid outputs are %b", cycle, valid_outputs);
        errors++;
      end
      @(posedge clk);
      ptp_time <= ptp_time + 1'b1;
    end

    // Release reset and watch through the initialization sweep
    rst <= 1'b0;
    reported = '0;
    $display("gate reset: reset released, watching %0d cycles", WatchCycles);
    for (int unsigned cycle = 0; cycle < WatchCycles; cycle++) begin
      @(negedge clk);
      errors += check_known("after reset", cycle);
      if (cycle % 1000 == 0) $display("gate reset: %0d cycles after reset", cycle);
      @(posedge clk);
      ptp_time <= ptp_time + 1'b1;
    end

    // Summarize by output
    for (int unsigned index = 0; index < ControlCount; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("gate reset: %s unknown in %0d cycles", ControlNames[index],
                 unknown_cycles[index]);
      end
    end
    if (errors == 0) begin
      $display("gate reset: every control output known from the third reset cycle on");
      $display("TEST PASSED");
    end else begin
      $display("gate reset: %0d unknown or wrong control output samples", errors);
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
