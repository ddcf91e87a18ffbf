// Mainz-TOE top level

module mz_top
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [PtpW-1:0] ptp_time,
    output logic irq,

    // Registers
    input logic [AxilAddrW-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AxilDataW-1:0] s_axil_wdata,
    input logic [AxilDataW/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AxilAddrW-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // Command window
    input logic [AxiIdW-1:0] s_axi_awid,
    input logic [AxiAddrW-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [AxiDataW-1:0] s_axi_wdata,
    input logic [AxiDataW/8-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [AxiIdW-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [AxiIdW-1:0] s_axi_arid,
    input logic [AxiAddrW-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    output logic [AxiIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,

    // Event stream
    output logic [EvtDataW-1:0] m_axis_evt_tdata,
    output logic [EvtDataW/8-1:0] m_axis_evt_tkeep,
    output logic m_axis_evt_tlast,
    output logic m_axis_evt_tvalid,
    input logic m_axis_evt_tready,

    // Ticks
    input logic [TickDataW-1:0] s_axis_tick_tdata,
    input logic s_axis_tick_tlast,
    input logic s_axis_tick_tvalid,
    output logic s_axis_tick_tready,

    // MAC transmit
    output logic [MacDataW-1:0] m_axis_tx_tdata,
    output logic [MacDataW/8-1:0] m_axis_tx_tkeep,
    output logic m_axis_tx_tlast,
    output logic m_axis_tx_tuser,
    output logic m_axis_tx_tvalid,
    input logic m_axis_tx_tready,

    // MAC receive
    input logic [MacDataW-1:0] s_axis_rx_tdata,
    input logic [MacDataW/8-1:0] s_axis_rx_tkeep,
    input logic s_axis_rx_tlast,
    input logic s_axis_rx_tuser,
    input logic s_axis_rx_tvalid,

    // DDR
    output logic [DdrIdW-1:0] m_axi_ddr_awid,
    output logic [DdrAddrW-1:0] m_axi_ddr_awaddr,
    output logic [7:0] m_axi_ddr_awlen,
    output logic [2:0] m_axi_ddr_awsize,
    output logic [1:0] m_axi_ddr_awburst,
    output logic m_axi_ddr_awvalid,
    input logic m_axi_ddr_awready,
    output logic [DdrDataW-1:0] m_axi_ddr_wdata,
    output logic [DdrDataW/8-1:0] m_axi_ddr_wstrb,
    output logic m_axi_ddr_wlast,
    output logic m_axi_ddr_wvalid,
    input logic m_axi_ddr_wready,
    input logic [DdrIdW-1:0] m_axi_ddr_bid,
    input logic [1:0] m_axi_ddr_bresp,
    input logic m_axi_ddr_bvalid,
    output logic m_axi_ddr_bready,
    output logic [DdrIdW-1:0] m_axi_ddr_arid,
    output logic [DdrAddrW-1:0] m_axi_ddr_araddr,
    output logic [7:0] m_axi_ddr_arlen,
    output logic [2:0] m_axi_ddr_arsize,
    output logic [1:0] m_axi_ddr_arburst,
    output logic m_axi_ddr_arvalid,
    input logic m_axi_ddr_arready,
    input logic [DdrIdW-1:0] m_axi_ddr_rid,
    input logic [DdrDataW-1:0] m_axi_ddr_rdata,
    input logic [1:0] m_axi_ddr_rresp,
    input logic m_axi_ddr_rlast,
    input logic m_axi_ddr_rvalid,
    output logic m_axi_ddr_rready
);

  // ---------------------------------------------------------------------------
  // External channels
  // ---------------------------------------------------------------------------

  mz_axil_if #(
      .AddrW(AxilAddrW),
      .DataW(AxilDataW)
  ) axil ();

  mz_axi_if #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW),
      .IdW  (AxiIdW)
  ) axi ();

  mz_axi_if #(
      .AddrW(DdrAddrW),
      .DataW(DdrDataW),
      .IdW  (DdrIdW)
  ) ddr ();

  mz_axis_if #(
      .DataW(EvtDataW),
      .UserW(1)
  ) evt_out ();

  mz_axis_if #(
      .DataW(TickDataW),
      .UserW(1)
  ) tick ();

  mz_axis_if #(
      .DataW(MacDataW),
      .UserW(1)
  ) mac_tx ();

  mz_axis_if #(
      .DataW(MacDataW),
      .UserW(1)
  ) mac_rx ();

  // ---------------------------------------------------------------------------
  // Unit-to-unit channels
  // ---------------------------------------------------------------------------

  mz_cfg_if cfg ();
  mz_stat_if stat_all ();
  mz_stat_if stat_host ();
  mz_stat_if stat_trig ();
  mz_stat_if stat_tmpl ();
  mz_stat_if stat_sess ();
  mz_stat_if stat_txb ();
  mz_stat_if stat_rtx ();
  mz_stat_if stat_rx ();
  mz_stat_if stat_tmr ();
  mz_stat_if stat_aes ();
  mz_stat_if stat_ghash ();

  mz_cmd_if cmd_trig ();
  mz_cmd_if cmd_tmpl ();
  mz_cmd_if cmd_sess ();
  mz_done_if done_trig ();
  mz_done_if done_tmpl ();
  mz_done_if done_sess ();
  mz_evt_if evt_sess ();
  mz_rxevt_if rxevt ();
  mz_hbuf_rd_if hbuf_tmpl ();
  mz_hbuf_rd_if hbuf_txb ();

  mz_hit_if hit ();
  mz_gen_if gen ();
  mz_bind_if bind_tmpl ();
  mz_fire_rpt_if fire_rpt ();
  mz_install_if install ();
  mz_job_if job ();
  mz_frame_done_if frame_done ();
  mz_tpl_rd_if tpl_rd ();
  mz_prep_if prep ();
  mz_ctr_if ctr ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_tmr_req_if tmr_req ();
  mz_rtx_req_if rtx_req ();
  mz_resend_if resend ();
  mz_ring_wr_if ring_wr ();
  mz_ring_stat_if ring_stat ();

  mz_aes_key_if aes_key ();
  mz_rec_if rec ();
  mz_ks_rd_if ks_fire ();
  mz_ks_rd_if ks_pre ();
  mz_ks_job_if ks_job ();
  mz_gh_tmpl_if gh_tmpl ();
  mz_gh_fix_if gh_fix ();
  mz_tag_if gh_tag ();
  mz_gh_rdy_if gh_rdy ();
  mz_hs_tag_if hs_tag ();

  logic host_init_done;
  logic trig_init_done;
  logic tmpl_init_done;
  logic sess_init_done;
  logic txb_init_done;
  logic rtx_init_done;
  logic rx_init_done;
  logic tmr_init_done;
  logic aes_init_done;
  logic ghash_init_done;
  logic units_init_done;

  logic unit_rst;
  ptp_t ptp_q;

  // Register the reset and the PTP time once for every unit. The units enter reset one
  // cycle after rst, so every port is closed in that cycle as well.
  always_ff @(posedge clk) begin
    unit_rst <= rst;
    ptp_q <= ptp_time;
  end

  // ---------------------------------------------------------------------------
  // Flat ports to channels
  // ---------------------------------------------------------------------------

  assign axil.awaddr = s_axil_awaddr;
  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready && !unit_rst;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready && !unit_rst;
  assign s_axil_bresp = axil.bresp;
  assign s_axil_bvalid = axil.bvalid && !unit_rst;
  assign axil.bready = s_axil_bready;
  assign axil.araddr = s_axil_araddr;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready && !unit_rst;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;
  assign s_axil_rvalid = axil.rvalid && !unit_rst;
  assign axil.rready = s_axil_rready;

  assign axi.awid = s_axi_awid;
  assign axi.awaddr = s_axi_awaddr;
  assign axi.awlen = s_axi_awlen;
  assign axi.awsize = s_axi_awsize;
  assign axi.awburst = s_axi_awburst;
  assign axi.awvalid = s_axi_awvalid;
  assign s_axi_awready = axi.awready && !unit_rst;
  assign axi.wdata = s_axi_wdata;
  assign axi.wstrb = s_axi_wstrb;
  assign axi.wlast = s_axi_wlast;
  assign axi.wvalid = s_axi_wvalid;
  assign s_axi_wready = axi.wready && !unit_rst;
  assign s_axi_bid = axi.bid;
  assign s_axi_bresp = axi.bresp;
  assign s_axi_bvalid = axi.bvalid && !unit_rst;
  assign axi.bready = s_axi_bready;
  assign axi.arid = s_axi_arid;
  assign axi.araddr = s_axi_araddr;
  assign axi.arlen = s_axi_arlen;
  assign axi.arsize = s_axi_arsize;
  assign axi.arburst = s_axi_arburst;
  assign axi.arvalid = s_axi_arvalid;
  assign s_axi_arready = axi.arready && !unit_rst;
  assign s_axi_rid = axi.rid;
  assign s_axi_rdata = axi.rdata;
  assign s_axi_rresp = axi.rresp;
  // Qualify each last flag with its valid, because the storage behind it is not reset
  assign s_axi_rlast = axi.rlast && s_axi_rvalid;
  assign s_axi_rvalid = axi.rvalid && !unit_rst;
  assign axi.rready = s_axi_rready;

  assign m_axis_evt_tdata = evt_out.tdata;
  assign m_axis_evt_tkeep = evt_out.tkeep;
  assign m_axis_evt_tlast = evt_out.tlast && m_axis_evt_tvalid;
  assign m_axis_evt_tvalid = evt_out.tvalid && !unit_rst;
  assign evt_out.tready = m_axis_evt_tready;

  assign tick.tdata = s_axis_tick_tdata;
  assign tick.tkeep = '1;
  assign tick.tlast = s_axis_tick_tlast;
  assign tick.tuser = '0;
  assign tick.tvalid = s_axis_tick_tvalid;
  assign s_axis_tick_tready = tick.tready && !unit_rst;

  assign m_axis_tx_tdata = mac_tx.tdata;
  assign m_axis_tx_tkeep = mac_tx.tkeep;
  assign m_axis_tx_tlast = mac_tx.tlast && m_axis_tx_tvalid;
  assign m_axis_tx_tuser = mac_tx.tuser[0];
  assign m_axis_tx_tvalid = mac_tx.tvalid && !unit_rst;
  assign mac_tx.tready = m_axis_tx_tready;

  // The receive port has no backpressure, so the unit's tready is left open
  assign mac_rx.tdata = s_axis_rx_tdata;
  assign mac_rx.tkeep = s_axis_rx_tkeep;
  assign mac_rx.tlast = s_axis_rx_tlast;
  assign mac_rx.tuser = s_axis_rx_tuser;
  assign mac_rx.tvalid = s_axis_rx_tvalid;

  assign m_axi_ddr_awid = ddr.awid;
  assign m_axi_ddr_awaddr = ddr.awaddr;
  assign m_axi_ddr_awlen = ddr.awlen;
  assign m_axi_ddr_awsize = ddr.awsize;
  assign m_axi_ddr_awburst = ddr.awburst;
  assign m_axi_ddr_awvalid = ddr.awvalid && !unit_rst;
  assign ddr.awready = m_axi_ddr_awready;
  assign m_axi_ddr_wdata = ddr.wdata;
  assign m_axi_ddr_wstrb = ddr.wstrb;
  assign m_axi_ddr_wlast = ddr.wlast && m_axi_ddr_wvalid;
  assign m_axi_ddr_wvalid = ddr.wvalid && !unit_rst;
  assign ddr.wready = m_axi_ddr_wready;
  assign ddr.bid = m_axi_ddr_bid;
  assign ddr.bresp = m_axi_ddr_bresp;
  assign ddr.bvalid = m_axi_ddr_bvalid;
  assign m_axi_ddr_bready = ddr.bready && !unit_rst;
  assign m_axi_ddr_arid = ddr.arid;
  assign m_axi_ddr_araddr = ddr.araddr;
  assign m_axi_ddr_arlen = ddr.arlen;
  assign m_axi_ddr_arsize = ddr.arsize;
  assign m_axi_ddr_arburst = ddr.arburst;
  assign m_axi_ddr_arvalid = ddr.arvalid && !unit_rst;
  assign ddr.arready = m_axi_ddr_arready;
  assign ddr.rid = m_axi_ddr_rid;
  assign ddr.rdata = m_axi_ddr_rdata;
  assign ddr.rresp = m_axi_ddr_rresp;
  assign ddr.rlast = m_axi_ddr_rlast;
  assign ddr.rvalid = m_axi_ddr_rvalid;
  assign m_axi_ddr_rready = ddr.rready && !unit_rst;

  // Merge statistics and initialization status
  assign stat_all.inc = stat_host.inc | stat_trig.inc | stat_tmpl.inc | stat_sess.inc |
      stat_txb.inc | stat_rtx.inc | stat_rx.inc | stat_tmr.inc | stat_aes.inc | stat_ghash.inc;
  assign stat_all.ddr_error = stat_rtx.ddr_error;
  assign stat_all.rx_drop = stat_rx.rx_drop;

  assign units_init_done = trig_init_done & tmpl_init_done & sess_init_done & txb_init_done &
      rtx_init_done & rx_init_done & tmr_init_done & aes_init_done & ghash_init_done;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  mz_host u_host (
      .clk(clk),
      .rst(unit_rst),
      .init_done(host_init_done),
      .stat(stat_host),
      .cfg(cfg),
      .stat_in(stat_all),
      .axil(axil),
      .axi(axi),
      .evt_out(evt_out),
      .irq(irq),
      .units_init_done(units_init_done),
      .stamp_next(gen.stamp_next),
      .cmd_trig(cmd_trig),
      .cmd_tmpl(cmd_tmpl),
      .cmd_sess(cmd_sess),
      .done_trig(done_trig),
      .done_tmpl(done_tmpl),
      .done_sess(done_sess),
      .evt_sess(evt_sess),
      .rxevt(rxevt),
      .hbuf_tmpl(hbuf_tmpl),
      .hbuf_txb(hbuf_txb)
  );

  mz_trig u_trig (
      .clk(clk),
      .rst(unit_rst),
      .init_done(trig_init_done),
      .stat(stat_trig),
      .cfg(cfg),
      .tick(tick),
      .cmd(cmd_trig),
      .done(done_trig),
      .hit(hit),
      .install(install),
      .gen(gen),
      .binding(bind_tmpl),
      .fire_rpt(fire_rpt)
  );

  mz_tmpl u_tmpl (
      .clk(clk),
      .rst(unit_rst),
      .init_done(tmpl_init_done),
      .stat(stat_tmpl),
      .cfg(cfg),
      .ptp_time(ptp_q),
      .cmd(cmd_tmpl),
      .done(done_tmpl),
      .hbuf(hbuf_tmpl),
      .binding(bind_tmpl),
      .prep(prep),
      .tpl_rd(tpl_rd),
      .ctr(ctr),
      .install(install),
      .gh_tmpl(gh_tmpl),
      .gh_fix(gh_fix)
  );

  mz_sess u_sess (
      .clk(clk),
      .rst(unit_rst),
      .init_done(sess_init_done),
      .stat(stat_sess),
      .cfg(cfg),
      .ptp_time(ptp_q),
      .cmd(cmd_sess),
      .done(done_sess),
      .evt(evt_sess),
      .hit(hit),
      .install(install),
      .gen(gen),
      .fire_rpt(fire_rpt),
      .job(job),
      .prep(prep),
      .frame_done(frame_done),
      .ctr(ctr),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .tmr_req(tmr_req),
      .resend(resend),
      .ring_stat(ring_stat),
      .key(aes_key),
      .rec(rec),
      .gh_rdy(gh_rdy)
  );

  mz_txb u_txb (
      .clk(clk),
      .rst(unit_rst),
      .init_done(txb_init_done),
      .stat(stat_txb),
      .cfg(cfg),
      .ptp_time(ptp_q),
      .job(job),
      .frame_done(frame_done),
      .tpl_rd(tpl_rd),
      .hbuf(hbuf_txb),
      .ring_wr(ring_wr),
      .resend(resend),
      .mac_tx(mac_tx),
      .ks_fire(ks_fire),
      .ks_job(ks_job),
      .rec(rec),
      .tag(gh_tag),
      .hs_tag(hs_tag)
  );

  mz_rtx u_rtx (
      .clk(clk),
      .rst(unit_rst),
      .init_done(rtx_init_done),
      .stat(stat_rtx),
      .cfg(cfg),
      .ddr(ddr),
      .ring_wr(ring_wr),
      .resend(resend),
      .rtx_req(rtx_req),
      .ring_stat(ring_stat),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd)
  );

  mz_rx u_rx (
      .clk(clk),
      .rst(unit_rst),
      .init_done(rx_init_done),
      .stat(stat_rx),
      .cfg(cfg),
      .ptp_time(ptp_q),
      .mac_rx(mac_rx),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .rxevt(rxevt)
  );

  mz_tmr u_tmr (
      .clk(clk),
      .rst(unit_rst),
      .init_done(tmr_init_done),
      .stat(stat_tmr),
      .cfg(cfg),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .tmr_req(tmr_req),
      .rtx_req(rtx_req)
  );

  mz_aes u_aes (
      .clk(clk),
      .rst(unit_rst),
      .init_done(aes_init_done),
      .stat(stat_aes),
      .cfg(cfg),
      .key(aes_key),
      .install(install),
      .rec(rec),
      .ks_fire(ks_fire),
      .ks_pre(ks_pre),
      .ks_job(ks_job),
      .tmpl(gh_tmpl)
  );

  mz_ghash u_ghash (
      .clk(clk),
      .rst(unit_rst),
      .init_done(ghash_init_done),
      .stat(stat_ghash),
      .cfg(cfg),
      .install(install),
      .key(aes_key),
      .ks_pre(ks_pre),
      .tmpl_busy(bind_tmpl.tmpl_busy),
      .tmpl(gh_tmpl),
      .fix(gh_fix),
      .tag(gh_tag),
      .rdy(gh_rdy),
      .hs(hs_tag)
  );
endmodule
