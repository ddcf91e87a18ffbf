// Retransmit ring manager

module mz_rtx
  import mz_pkg::*;
#(
    parameter int unsigned Sessions = CfgSessions
) (
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,

    mz_axi_if.mst ddr,
    mz_ring_wr_if.dst ring_wr,
    mz_resend_if.src resend,
    mz_rtx_req_if.dst rtx_req,
    mz_ring_stat_if.src ring_stat,
    mz_install_if.dst install,
    mz_txcommit_if.dst txcommit,
    mz_ackupd_if.dst ackupd
);
  localparam int unsigned SidIdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned ErrDepth = 4;

  // ---------------------------------------------------------------------------
  // Per-session ring placement and written-through points
  // ---------------------------------------------------------------------------

  logic [Sessions-1:0][DdrAddrW-1:0] ring_base;
  logic [Sessions-1:0][DdrAddrW-1:0] ring_mask;
  seq_t wt_seq[Sessions];
  cmd_install_w2_t inst_w2;
  cmd_install_w7_t inst_w7;
  logic inst_start;

  assign inst_w2 = cmd_install_w2_t'(install.words[2]);
  assign inst_w7 = cmd_install_w7_t'(install.words[7]);
  assign inst_start = install.valid && install.active;

  logic wt_valid;
  sid_t wt_sid;
  seq_t wt_value;
  logic resp_valid;

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sessions; s++) begin
      if (inst_start && install.sid[SidIdxW-1:0] == SidIdxW'(s)) begin
        ring_base[s] <= inst_w7.ring_base;
        ring_mask[s] <= (DdrAddrW'(1) << inst_w7.ring_log2[5:0]) - 1'b1;
        wt_seq[s] <= inst_w2.snd_nxt;
      end else if (wt_valid && wt_sid[SidIdxW-1:0] == SidIdxW'(s)) begin
        wt_seq[s] <= wt_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  logic beat_valid;
  logic beat_ready;
  logic [MacDataW-1:0] beat_data;
  logic [3:0] beat_nbytes;
  logic beat_first;
  logic beat_last;
  logic [3:0] beat_off;
  logic hdr_valid;
  logic hdr_ready;
  sid_t hdr_sid;
  seq_t hdr_seq;
  logic [15:0] hdr_len;
  logic line_valid;
  logic line_ready;
  logic [DdrDataW-1:0] line_data;
  logic [DdrDataW/8-1:0] line_strb;
  logic wr_err_valid;
  sid_t wr_err_sid;

  mz_rtx_wfifo u_wfifo (
      .clk(clk),
      .rst(rst),
      .ring_wr(ring_wr),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data(beat_data),
      .beat_nbytes(beat_nbytes),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_off(beat_off),
      .hdr_valid(hdr_valid),
      .hdr_ready(hdr_ready),
      .hdr_sid(hdr_sid),
      .hdr_seq(hdr_seq),
      .hdr_len(hdr_len)
  );

  mz_rtx_wpack u_wpack (
      .clk(clk),
      .rst(rst),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data(beat_data),
      .beat_nbytes(beat_nbytes),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_off(beat_off),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line_data(line_data),
      .line_strb(line_strb)
  );

  mz_rtx_wr #(
      .Sessions(Sessions)
  ) u_wr (
      .clk(clk),
      .rst(rst),
      .hdr_valid(hdr_valid),
      .hdr_ready(hdr_ready),
      .hdr_sid(hdr_sid),
      .hdr_seq(hdr_seq),
      .hdr_len(hdr_len),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line_data(line_data),
      .line_strb(line_strb),
      .ring_base(ring_base),
      .ring_mask(ring_mask),
      .awid(ddr.awid),
      .awaddr(ddr.awaddr),
      .awlen(ddr.awlen),
      .awsize(ddr.awsize),
      .awburst(ddr.awburst),
      .awvalid(ddr.awvalid),
      .awready(ddr.awready),
      .wdata(ddr.wdata),
      .wstrb(ddr.wstrb),
      .wlast(ddr.wlast),
      .wvalid(ddr.wvalid),
      .wready(ddr.wready),
      .bid(ddr.bid),
      .bresp(ddr.bresp),
      .bvalid(ddr.bvalid),
      .bready(ddr.bready),
      .wt_valid(wt_valid),
      .wt_sid(wt_sid),
      .wt_seq(wt_value),
      .resp_valid(resp_valid),
      .err_valid(wr_err_valid),
      .err_sid(wr_err_sid)
  );

  assign ring_stat.resp_valid = resp_valid;
  assign ring_stat.resp_sid   = wt_sid;
  assign ring_stat.resp_low   = wt_value[15:0];

  // ---------------------------------------------------------------------------
  // Descriptors and ring edges
  // ---------------------------------------------------------------------------

  logic [Sessions-1:0] head_valid;
  seq_t head_seq[Sessions];
  logic [15:0] head_len[Sessions];
  logic [15:0] head_sum[Sessions];
  seq_t acked[Sessions];
  logic [Sessions-1:0] head_settling;
  logic [Sessions-1:0] desc_avail;
  logic [Sessions-1:0] desc_after_one;
  logic [Sessions-1:0] desc_after_two;
  logic [Sessions-1:0] rd_hold;
  logic desc_push;

  assign desc_push = txcommit.valid && txcommit.pay_len != 16'd0 &&
      (txcommit.kind == JOB_FIRE || txcommit.kind == JOB_HOST_SEG);

  mz_rtx_desc #(
      .Sessions(Sessions)
  ) u_desc (
      .clk(clk),
      .rst(rst),
      .reset_valid(inst_start),
      .reset_sid(install.sid),
      .reset_una(inst_w2.snd_nxt),
      .ring_mask(ring_mask),
      .push_valid(desc_push),
      .push_sid(txcommit.sid),
      .push_seq(txcommit.seq),
      .push_len(txcommit.pay_len),
      .push_sum(txcommit.pay_sum),
      .una_valid(ackupd.valid && ackupd.una_valid),
      .una_sid(ackupd.sid),
      .una_seq(ackupd.snd_una),
      .rd_hold(rd_hold),
      .desc_avail(desc_avail),
      .desc_after_one(desc_after_one),
      .desc_after_two(desc_after_two),
      .head_valid(head_valid),
      .head_seq(head_seq),
      .head_len(head_len),
      .head_sum(head_sum),
      .acked(acked),
      .head_settling(head_settling),
      .edge_valid(ring_stat.edge_valid),
      .edge_sid(ring_stat.edge_sid),
      .edge_seq(ring_stat.edge_seq)
  );

  always_comb begin
    ring_stat.desc_avail = '0;
    ring_stat.desc_after_one = '0;
    ring_stat.desc_after_two = '0;
    ring_stat.desc_avail[Sessions-1:0] = desc_avail;
    ring_stat.desc_after_one[Sessions-1:0] = desc_after_one;
    ring_stat.desc_after_two[Sessions-1:0] = desc_after_two;
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  logic rd_err_valid;
  sid_t rd_err_sid;
  logic req_valid;
  logic req_ready;
  sid_t req_sid;

  // Register each resend request before it meets the head descriptors
  assign rtx_req.ready = !req_valid || req_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_valid <= 1'b0;
    end else if (rtx_req.ready) begin
      req_valid <= rtx_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rtx_req.ready) begin
      req_sid <= rtx_req.sid;
    end
  end

  mz_rtx_rd #(
      .Sessions(Sessions)
  ) u_rd (
      .clk(clk),
      .rst(rst),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_sid(req_sid),
      .stop(install.stop[Sessions-1:0]),
      .head_valid(head_valid),
      .head_seq(head_seq),
      .head_len(head_len),
      .head_sum(head_sum),
      .wt_seq(wt_seq),
      .acked(acked),
      .head_settling(head_settling),
      .ring_base(ring_base),
      .ring_mask(ring_mask),
      .arid(ddr.arid),
      .araddr(ddr.araddr),
      .arlen(ddr.arlen),
      .arsize(ddr.arsize),
      .arburst(ddr.arburst),
      .arvalid(ddr.arvalid),
      .arready(ddr.arready),
      .rid(ddr.rid),
      .rdata(ddr.rdata),
      .rresp(ddr.rresp),
      .rlast(ddr.rlast),
      .rvalid(ddr.rvalid),
      .rready(ddr.rready),
      .resend(resend),
      .err_valid(rd_err_valid),
      .err_sid(rd_err_sid),
      .rd_hold(rd_hold)
  );

  // Sessions with a resend read outstanding, for the handback
  always_ff @(posedge clk) begin
    if (rst) begin
      ring_stat.rd_busy <= '0;
    end else begin
      ring_stat.rd_busy <= CfgSessions'(rd_hold);
    end
  end

  // ---------------------------------------------------------------------------
  // DDR errors to the timers
  // ---------------------------------------------------------------------------

  logic [1:0] err_empty;
  logic [1:0] err_full;
  sid_t err_head[2];
  logic [1:0] err_pop;

  // Write and read errors queue apart, and the write queue is served first
  mz_fifo #(
      .Width(SidW),
      .Depth(ErrDepth)
  ) u_wr_err (
      .clk  (clk),
      .rst  (rst),
      .push (wr_err_valid && !err_full[0]),
      .wdata(wr_err_sid),
      .pop  (err_pop[0]),
      .rdata(err_head[0]),
      .empty(err_empty[0]),
      .full (err_full[0]),
      .count()
  );

  mz_fifo #(
      .Width(SidW),
      .Depth(ErrDepth)
  ) u_rd_err (
      .clk  (clk),
      .rst  (rst),
      .push (rd_err_valid && !err_full[1]),
      .wdata(rd_err_sid),
      .pop  (err_pop[1]),
      .rdata(err_head[1]),
      .empty(err_empty[1]),
      .full (err_full[1]),
      .count()
  );

  assign err_pop[0] = !err_empty[0];
  assign err_pop[1] = err_empty[0] && !err_empty[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      rtx_req.err_valid <= 1'b0;
    end else begin
      rtx_req.err_valid <= |err_pop;
    end
  end

  always_ff @(posedge clk) begin
    rtx_req.err_sid <= err_pop[0] ? err_head[0] : err_head[1];
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  always_comb begin
    stat.inc = '0;
    stat.inc[int'(STAT_DDR_ERRORS)] = wr_err_valid || rd_err_valid;
    stat.ddr_error = wr_err_valid || rd_err_valid;
    stat.rx_drop = 1'b0;
  end
endmodule
