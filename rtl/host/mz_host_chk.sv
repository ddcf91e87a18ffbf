// Host unit checker

module mz_host_chk
  import mz_pkg::*;
#(
    parameter int unsigned CmdqDepth = 128,
    parameter int unsigned EvtDepth = 512,
    parameter int unsigned EvtReserve = 2 * (MaxHitsPerTick + 8),
    localparam int unsigned CmdqCountW = $clog2(CmdqDepth + 1),
    localparam int unsigned EvtCountW = $clog2(EvtDepth + 1),
    localparam int unsigned EvtBeatW = EvtDataW + EvtDataW / 8 + 1,
    localparam int unsigned BW = AxiIdW + 2,
    localparam int unsigned RW = AxiIdW + AxiDataW + 3,
    localparam int unsigned CmdW = CmdMaxWords * AxiDataW + 4
) (
    input logic clk,
    input logic rst,
    input logic ready,

    // Channels driven by the unit
    input logic evt_valid,
    input logic evt_ready,
    input logic [EvtBeatW-1:0] evt_beat,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [BW-1:0] axi_b,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic [RW-1:0] axi_r,
    input logic axil_bvalid,
    input logic axil_bready,
    input logic [1:0] axil_b,
    input logic axil_rvalid,
    input logic axil_rready,
    input logic [AxilDataW+1:0] axil_r,
    input logic [2:0] cmd_valid,
    input logic [2:0] cmd_ready,
    input logic [2:0][CmdW-1:0] cmd_payload,

    // Accepting ports
    input logic axi_awready,
    input logic axi_wready,
    input logic axi_arready,
    input logic rx_tready,
    input logic [2:0] done_ready,
    input logic sess_ready,

    // Completions
    input logic [2:0] done_valid,
    input logic [7:0] pend_count,
    input logic [1:0] pend_unit,

    // Queues
    input logic cmdq_push,
    input logic cmdq_full,
    input logic [CmdqCountW-1:0] cmdq_count,
    input logic [EvtCountW-1:0] evt_free,
    input logic [EvtCountW:0] evt_bulk_level,
    input logic evt_write,
    input logic evt_write_fire,

    // Buffer port grants
    input logic txb_req,
    input logic txb_gnt,
    input logic tmpl_req,
    input logic tmpl_gnt,
    input logic axi_rd_gnt
);
  localparam string UnitName[3] = '{"trigger", "template", "session"};

  // Handshakes of every channel the unit drives
  mz_hs_chk #(
      .Width(EvtBeatW),
      .Name ("host event stream")
  ) u_evt_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(evt_valid),
      .ready(evt_ready),
      .data (evt_beat)
  );

  mz_hs_chk #(
      .Width(BW),
      .Name ("command window B")
  ) u_b_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(axi_bvalid),
      .ready(axi_bready),
      .data (axi_b)
  );

  mz_hs_chk #(
      .Width(RW),
      .Name ("command window R")
  ) u_r_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(axi_rvalid),
      .ready(axi_rready),
      .data (axi_r)
  );

  mz_hs_chk #(
      .Width(2),
      .Name ("register B")
  ) u_lite_b_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(axil_bvalid),
      .ready(axil_bready),
      .data (axil_b)
  );

  mz_hs_chk #(
      .Width(AxilDataW + 2),
      .Name ("register R")
  ) u_lite_r_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(axil_rvalid),
      .ready(axil_rready),
      .data (axil_r)
  );

  for (genvar unit = 0; unit < 3; unit++) begin : g_cmd
    mz_hs_chk #(
        .Width(CmdW),
        .Name ("host command")
    ) u_cmd_hs (
        .clk  (clk),
        .rst  (rst),
        .valid(cmd_valid[unit]),
        .ready(cmd_ready[unit]),
        .data (cmd_payload[unit])
    );

    // Completion only from the unit that holds dispatched commands
    a_done_owed :
    assert property (@(posedge clk) disable iff (rst)
        done_valid[unit] |-> (pend_count != '0) && (pend_unit == 2'(unit)))
    else $error("host: %s unit completed a command it was not given", UnitName[unit]);
  end

  // One unit at a time receives a command
  a_cmd_one_hot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cmd_valid))
  else $error("host: command offered to two units");

  // A command to another unit waits for every completion
  a_cmd_order :
  assert property (@(posedge clk) disable iff (rst)
      (cmd_valid != '0) && (pend_count != '0) |-> cmd_valid[pend_unit])
  else $error("host: command dispatched before earlier commands completed");

  // Nothing is accepted before every unit is ready
  a_quiet_until_ready :
  assert property (@(posedge clk) disable iff (rst)
      !ready |-> !axi_awready && !axi_wready && !axi_arready && !rx_tready
                 && (done_ready == '0) && !sess_ready && (cmd_valid == '0))
  else $error("host: transfer accepted before the units are ready");

  // Queue bounds
  a_cmdq_bound :
  assert property (@(posedge clk) disable iff (rst) cmdq_count <= CmdqCountW'(CmdqDepth))
  else $error("host: command queue count out of range");

  a_cmdq_no_overflow :
  assert property (@(posedge clk) disable iff (rst) cmdq_push |-> !cmdq_full)
  else $error("host: command queue written while full");

  a_evt_bound :
  assert property (@(posedge clk) disable iff (rst) evt_free <= EvtCountW'(EvtDepth))
  else $error("host: event FIFO count out of range");

  // The space counter outside the fire reserve follows the free count
  a_evt_bulk_level :
  assert property (@(posedge clk) disable iff (rst)
      evt_bulk_level == (EvtCountW + 1)'(evt_free) - (EvtCountW + 1)'(EvtReserve))
  else $error("host: event space outside the reserve out of step");

  a_evt_no_overflow :
  assert property (@(posedge clk) disable iff (rst) evt_write |-> evt_free != '0)
  else $error("host: event FIFO written while full");

  // Only fire events may take the last EvtReserve beats
  a_fire_reserve :
  assert property (@(posedge clk) disable iff (rst)
      evt_write && !evt_write_fire |-> evt_free > EvtCountW'(EvtReserve))
  else $error("host: non-fire event written into the fire reserve");

  // One buffer access per cycle
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (rst)
      (!txb_gnt || txb_req) && (!tmpl_gnt || tmpl_req))
  else $error("host: buffer grant without a request");

  a_gnt_one_hot :
  assert property (@(posedge clk) disable iff (rst) $onehot0({txb_gnt, tmpl_gnt, axi_rd_gnt}))
  else $error("host: two buffer grants in one cycle");

  a_txb_first :
  assert property (@(posedge clk) disable iff (rst) txb_req |-> txb_gnt)
  else $error("host: frame builder read not granted at once");
endmodule

bind mz_host mz_host_chk #(
    .CmdqDepth (CmdqDepth),
    .EvtDepth  (EvtDepth),
    .EvtReserve(EvtReserve)
) u_mz_host_chk (
    .clk(clk),
    .rst(rst),
    .ready(ready),
    .evt_valid(evt_out.tvalid),
    .evt_ready(evt_out.tready),
    .evt_beat({evt_out.tlast, evt_out.tkeep, evt_out.tdata}),
    .axi_bvalid(axi.bvalid),
    .axi_bready(axi.bready),
    .axi_b({axi.bid, axi.bresp}),
    .axi_rvalid(axi.rvalid),
    .axi_rready(axi.rready),
    .axi_r({axi.rid, axi.rdata, axi.rresp, axi.rlast}),
    .axil_bvalid(axil.bvalid),
    .axil_bready(axil.bready),
    .axil_b(axil.bresp),
    .axil_rvalid(axil.rvalid),
    .axil_rready(axil.rready),
    .axil_r({axil.rdata, axil.rresp}),
    .cmd_valid({cmd_sess.valid, cmd_tmpl.valid, cmd_trig.valid}),
    .cmd_ready({cmd_sess.ready, cmd_tmpl.ready, cmd_trig.ready}),
    .cmd_payload({
      {cmd_sess.words, cmd_sess.nwords},
      {cmd_tmpl.words, cmd_tmpl.nwords},
      {cmd_trig.words, cmd_trig.nwords}
    }),
    .axi_awready(axi.awready),
    .axi_wready(axi.wready),
    .axi_arready(axi.arready),
    .rx_tready(rxevt.tready),
    .done_ready({done_sess.ready, done_tmpl.ready, done_trig.ready}),
    .sess_ready(evt_sess.ready),
    .done_valid({done_sess.valid, done_tmpl.valid, done_trig.valid}),
    .pend_count(u_cmdq.pend_count),
    .pend_unit(u_cmdq.pend_unit),
    .cmdq_push(cmdq_push),
    .cmdq_full(cmdq_full),
    .cmdq_count(u_cmdq.ram_count),
    .evt_free(u_evt.free_beats),
    .evt_bulk_level(u_evt.bulk_level),
    .evt_write(u_evt.fifo_write),
    .evt_write_fire(u_evt.sess_beat && evt_sess.fire),
    .txb_req(hbuf_txb.req),
    .txb_gnt(hbuf_txb.gnt),
    .tmpl_req(hbuf_tmpl.req),
    .tmpl_gnt(hbuf_tmpl.gnt),
    .axi_rd_gnt(rd_gnt)
);
