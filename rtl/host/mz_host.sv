// Host interface unit

module mz_host
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    input logic units_init_done,
    mz_axil_if.slv axil,
    mz_axi_if.slv axi,
    mz_axis_if.src evt_out,
    output logic irq,
    mz_cfg_if.src cfg,
    mz_stat_if.dst stat_in,
    input logic [StampW-1:0] stamp_next,
    mz_cmd_if.src cmd_trig,
    mz_cmd_if.src cmd_tmpl,
    mz_cmd_if.src cmd_sess,
    mz_done_if.dst done_trig,
    mz_done_if.dst done_tmpl,
    mz_done_if.dst done_sess,
    mz_evt_if.dst evt_sess,
    mz_rxevt_if.dst rxevt,
    mz_hbuf_rd_if.mem hbuf_tmpl,
    mz_hbuf_rd_if.mem hbuf_txb
);
  localparam int unsigned WordAddrW = $clog2(CfgHostBufBytes / 16);
  localparam int unsigned StrbW = AxiDataW / 8;
  localparam int unsigned CmdqDepth = 64;
  localparam int unsigned EvtDepth = 512;
  localparam int unsigned EvtReserve = 2 * (MaxHitsPerTick + 8);

  // Readiness: no port takes a transfer until every unit has initialized
  logic ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
      ready <= 1'b0;
    end else begin
      init_done <= 1'b1;
      ready <= init_done && units_init_done;
    end
  end

  // Command queue signals
  logic cmdq_push;
  logic [AxiDataW-1:0] cmdq_data;
  logic cmdq_full;
  logic [15:0] cmdq_space;
  logic cmdq_empty;
  logic [2:0] done_taken;
  logic local_valid;
  logic local_ready;
  tag_t local_tag;
  opcode_e local_opcode;
  status_e local_status;

  // Buffer port signals
  logic wr_valid;
  logic wr_ready;
  logic [WordAddrW-1:0] wr_addr;
  logic [AxiDataW-1:0] wr_data;
  logic [StrbW-1:0] wr_strb;
  logic wr_discard;
  logic wr_last;
  logic wr_last_done;
  logic rd_req;
  logic [WordAddrW-1:0] rd_addr;
  logic rd_gnt;
  logic rd_valid;
  logic [AxiDataW-1:0] rd_data;

  // Event signals
  logic cmd_error;
  logic event_sent;
  logic events_pending;

  // Own statistics, counted when they return through stat_in
  always_comb begin
    stat.inc = '0;
    stat.inc[4'(STAT_CMD_ERRORS)] = cmd_error;
    stat.inc[4'(STAT_EVENTS)] = event_sent;
    stat.ddr_error = 1'b0;
    stat.rx_drop = 1'b0;
  end

  mz_host_regs u_regs (
      .clk(clk),
      .rst(rst),
      .accept_en(init_done),
      .axil(axil),
      .cfg(cfg),
      .stat_in(stat_in),
      .units_ready(ready),
      .cmd_error(cmd_error),
      .events_pending(events_pending),
      .cmdq_empty(cmdq_empty),
      .cmdq_space(cmdq_space),
      .stamp_next(stamp_next),
      .irq(irq)
  );

  mz_host_axi u_axi (
      .clk(clk),
      .rst(rst),
      .accept_en(ready),
      .axi(axi),
      .cmdq_push(cmdq_push),
      .cmdq_data(cmdq_data),
      .cmdq_full(cmdq_full),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_discard(wr_discard),
      .wr_last(wr_last),
      .wr_last_done(wr_last_done),
      .rd_req(rd_req),
      .rd_addr(rd_addr),
      .rd_gnt(rd_gnt),
      .rd_valid(rd_valid),
      .rd_data(rd_data)
  );

  mz_host_hbuf u_hbuf (
      .clk(clk),
      .rst(rst),
      .hbuf_txb(hbuf_txb),
      .hbuf_tmpl(hbuf_tmpl),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_discard(wr_discard),
      .wr_last(wr_last),
      .wr_last_done(wr_last_done),
      .rd_req(rd_req),
      .rd_addr(rd_addr),
      .rd_gnt(rd_gnt),
      .rd_valid(rd_valid),
      .rd_data(rd_data)
  );

  mz_host_cmdq #(
      .Depth(CmdqDepth)
  ) u_cmdq (
      .clk(clk),
      .rst(rst),
      .accept_en(ready && cfg.enable),
      .push(cmdq_push),
      .push_data(cmdq_data),
      .full(cmdq_full),
      .space(cmdq_space),
      .empty(cmdq_empty),
      .cmd_trig(cmd_trig),
      .cmd_tmpl(cmd_tmpl),
      .cmd_sess(cmd_sess),
      .done_taken(done_taken),
      .local_valid(local_valid),
      .local_ready(local_ready),
      .local_tag(local_tag),
      .local_opcode(local_opcode),
      .local_status(local_status)
  );

  mz_host_evt #(
      .Depth  (EvtDepth),
      .Reserve(EvtReserve)
  ) u_evt (
      .clk(clk),
      .rst(rst),
      .accept_en(ready),
      .done_trig(done_trig),
      .done_tmpl(done_tmpl),
      .done_sess(done_sess),
      .local_valid(local_valid),
      .local_ready(local_ready),
      .local_tag(local_tag),
      .local_opcode(local_opcode),
      .local_status(local_status),
      .evt_sess(evt_sess),
      .rxevt(rxevt),
      .evt_out(evt_out),
      .done_taken(done_taken),
      .cmd_error(cmd_error),
      .event_sent(event_sent),
      .pending(events_pending)
  );
endmodule
