// Timers and congestion control

module mz_tmr
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,
    mz_install_if.dst install,
    mz_txcommit_if.dst txcommit,
    mz_ackupd_if.dst ackupd,
    mz_tmr_req_if.src tmr_req,
    mz_rtx_req_if.src rtx_req
);
  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned IdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned InCountW = $clog2(InQueueDepth + 1);
  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned RoomLimit = ReqDepth - PipeDepth - 1;

  typedef logic [IdxW-1:0] idx_t;

  // The timers own no statistics counter
  assign stat.inc = '0;
  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop = 1'b0;

  function automatic logic in_build(input sid_t sid);
    return 32'(sid) < Sessions;
  endfunction

  // ---------------------------------------------------------------------------
  // Install broadcast: floor product, then the initial window
  // ---------------------------------------------------------------------------

  // Only the size and sequence fields of the install words are kept here
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_install_w0_t inst_w0;
  cmd_install_w2_t inst_w2;
  cmd_install_w3_t inst_w3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inst1_valid;
  tmr_inst_t inst1;
  logic [7:0] inst1_floor_segs;
  logic [31:0] inst1_wnd;
  logic inst2_valid;
  tmr_inst_t inst2;
  logic [19:0] inst2_floor_low;
  logic [19:0] inst2_floor_high;
  logic [31:0] inst2_ten_mss;
  logic inst3_valid;
  tmr_inst_t inst3;
  logic [31:0] inst3_ten_mss;
  logic inst4_valid;
  tmr_inst_t inst4;

  assign inst_w0 = cmd_install_w0_t'(install.words[0]);
  assign inst_w2 = cmd_install_w2_t'(install.words[2]);
  assign inst_w3 = cmd_install_w3_t'(install.words[3]);

  always_ff @(posedge clk) begin
    if (rst) begin
      inst1_valid <= 1'b0;
      inst2_valid <= 1'b0;
      inst3_valid <= 1'b0;
      inst4_valid <= 1'b0;
    end else begin
      inst1_valid <= install.valid && in_build(install.sid);
      inst2_valid <= inst1_valid;
      inst3_valid <= inst2_valid;
      inst4_valid <= inst3_valid;
    end
  end

  // Take the floor product in two halves of the segment count
  always_ff @(posedge clk) begin
    inst1 <= '0;
    inst1.sid <= install.sid;
    inst1.active <= install.active;
    inst1.mss <= inst_w0.mss;
    inst1.snd_nxt <= inst_w2.snd_nxt;
    inst1_floor_segs <= inst_w0.cwnd_floor;
    inst1_wnd <= 32'(inst_w3.peer_wnd) << inst_w0.peer_wscale;

    inst2 <= inst1;
    inst2.short_wnd <= inst1_wnd < 32'(inst1.mss);
    inst2_floor_low <= 20'(inst1_floor_segs[3:0]) * 20'(inst1.mss);
    inst2_floor_high <= 20'(inst1_floor_segs[7:4]) * 20'(inst1.mss);
    inst2_ten_mss <= 32'(inst1.mss) * InitCwndSegs;

    inst3 <= inst2;
    inst3.floor <= FloorW'(inst2_floor_low) + (FloorW'(inst2_floor_high) << 4);
    inst3_ten_mss <= inst2_ten_mss;

    inst4 <= inst3;
    inst4.cwnd_init <= (inst3_ten_mss > 32'(inst3.floor)) ? inst3_ten_mss : 32'(inst3.floor);
  end

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  // Queue levels, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic inst_full;
  logic [InCountW-1:0] inst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic inst_empty;
  tmr_inst_t inst_head;
  logic inst_take;

  mz_fifo #(
      .Width($bits(tmr_inst_t)),
      .Depth(InQueueDepth)
  ) u_inst_q (
      .clk  (clk),
      .rst  (rst),
      .push (inst4_valid),
      .wdata(inst4),
      .pop  (inst_take),
      .rdata(inst_head),
      .empty(inst_empty),
      .full (inst_full),
      .count(inst_count)
  );

  // Segment facts and commits cannot be held, so each session keeps one
  // record of each, into which every later broadcast is merged
  logic ack_push;
  logic ack_valid;
  tmr_ack_t ack_head;
  logic ack_take;
  logic commit_push;
  logic commit_valid;
  tmr_commit_t commit_head;
  logic commit_take;
  logic commit_payload;
  logic commit_data;
  logic commit_resend;
  logic [Sessions-1:0] busy;
  logic pass_valid;
  sid_t pass_sid;
  logic [Sessions-1:0] low_block;
  logic tmr_room;
  logic rtx_room;
  logic ack_room;
  seq_t fact_snd_una;
  logic [WndW-1:0] fact_peer_wnd;
  seq_t fact_snd_nxt;

  assign ack_push = ackupd.valid && in_build(ackupd.sid);
  assign commit_push = txcommit.valid && in_build(txcommit.sid) && txcommit.kind != JOB_RAW;
  assign commit_payload = txcommit.pay_len != '0;
  assign commit_data = commit_payload && (txcommit.kind == JOB_FIRE || txcommit.kind == JOB_HOST_SEG);
  assign commit_resend = commit_payload && txcommit.kind == JOB_RESEND;
  assign ack_room = tmr_room && rtx_room;

  mz_tmr_pend u_pend (
      .clk(clk),
      .rst(rst),
      .ack_push(ack_push),
      .ack_sid(ackupd.sid),
      .ack_una_valid(ackupd.una_valid),
      .ack_snd_una(ackupd.snd_una),
      .ack_peer_wnd(ackupd.peer_wnd),
      .ack_dup(ackupd.dup_ack),
      .ack_in_order(ackupd.data_in_order),
      .ack_rst(ackupd.rst),
      .ack_fin(ackupd.fin),
      .commit_push(commit_push),
      .commit_sid(txcommit.sid),
      .commit_snd_nxt(txcommit.snd_nxt),
      .commit_data(commit_data),
      .commit_resend(commit_resend),
      .busy(busy),
      .ack_room(ack_room),
      .pass_valid(pass_valid),
      .pass_sid(pass_sid),
      .low_block(low_block),
      .ack_valid(ack_valid),
      .ack_head(ack_head),
      .ack_take(ack_take),
      .commit_valid(commit_valid),
      .commit_head(commit_head),
      .commit_take(commit_take),
      .fact_snd_una(fact_snd_una),
      .fact_peer_wnd(fact_peer_wnd),
      .fact_snd_nxt(fact_snd_nxt)
  );

  // DDR errors are kept as one pending bit per session, so a burst of error
  // responses for one ring can never overflow a queue. The lowest pending
  // session is registered before it enters the arbiter.
  logic [Sessions-1:0] err_pending;
  logic err_found;
  sid_t err_first;
  logic err_load;
  logic err_valid;
  sid_t err_sid;
  logic err_take;

  always_comb begin
    err_found = 1'b0;
    err_first = '0;
    for (int s = Sessions - 1; s >= 0; s--) begin
      if (err_pending[s]) begin
        err_found = 1'b1;
        err_first = sid_t'(s);
      end
    end
  end

  assign err_load = !err_valid || err_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      err_valid <= 1'b0;
      err_sid   <= '0;
    end else if (err_load) begin
      err_valid <= err_found;
      err_sid   <= err_first;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err_pending <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        if (rtx_req.err_valid && in_build(
                rtx_req.err_sid
            ) && idx_t'(rtx_req.err_sid) == idx_t'(s)) begin
          err_pending[s] <= 1'b1;
        end else if (err_load && err_found && idx_t'(err_first) == idx_t'(s)) begin
          err_pending[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Time base, state pipeline and request queues
  // ---------------------------------------------------------------------------

  // Register the held sessions, which come from the session table
  logic [Sessions-1:0] hold_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_q <= '0;
    end else begin
      hold_q <= tmr_req.persist_hold[Sessions-1:0];
    end
  end

  tmr_time_t now;
  logic visit_valid;
  sid_t visit_sid;
  logic visit_take;

  mz_tmr_sweep u_sweep (
      .clk(clk),
      .rst(rst),
      .run(init_done),
      .timer_tick(cfg.timer_tick),
      .now(now),
      .visit_valid(visit_valid),
      .visit_sid(visit_sid),
      .visit_take(visit_take)
  );

  logic tmr_push;
  tmr_req_t tmr_push_data;
  logic tmr_empty;
  logic tmr_full;
  logic [ReqCountW-1:0] tmr_count;
  tmr_req_t tmr_head;
  logic rtx_push;
  rtx_req_t rtx_push_data;
  logic rtx_empty;
  logic rtx_full;
  logic [ReqCountW-1:0] rtx_count;
  rtx_req_t rtx_head;

  mz_tmr_state u_state (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .cfg(cfg),
      .now(now),
      .inst_valid(!inst_empty),
      .inst_head(inst_head),
      .inst_take(inst_take),
      .ack_valid(ack_valid),
      .ack_head(ack_head),
      .ack_take(ack_take),
      .commit_valid(commit_valid),
      .commit_head(commit_head),
      .commit_take(commit_take),
      .fact_snd_una(fact_snd_una),
      .fact_peer_wnd(fact_peer_wnd),
      .fact_snd_nxt(fact_snd_nxt),
      .err_valid(err_valid),
      .err_sid(err_sid),
      .err_take(err_take),
      .visit_valid(visit_valid),
      .visit_sid(visit_sid),
      .visit_take(visit_take),
      .hold(hold_q),
      .low_block(low_block),
      .busy(busy),
      .pass_valid(pass_valid),
      .pass_sid(pass_sid),
      .tmr_room(tmr_room),
      .tmr_full(tmr_full),
      .rtx_room(rtx_room),
      .rtx_full(rtx_full),
      .tmr_push(tmr_push),
      .tmr_push_data(tmr_push_data),
      .rtx_push(rtx_push),
      .rtx_push_data(rtx_push_data),
      .cwnd_valid(tmr_req.cwnd_valid),
      .cwnd_sid(tmr_req.cwnd_sid),
      .cwnd(tmr_req.cwnd)
  );

  mz_fifo #(
      .Width($bits(tmr_req_t)),
      .Depth(ReqDepth)
  ) u_tmr_q (
      .clk  (clk),
      .rst  (rst),
      .push (tmr_push),
      .wdata(tmr_push_data),
      .pop  (tmr_req.valid && tmr_req.ready),
      .rdata(tmr_head),
      .empty(tmr_empty),
      .full (tmr_full),
      .count(tmr_count)
  );

  assign tmr_room = tmr_count <= ReqCountW'(RoomLimit);
  assign rtx_room = rtx_count <= ReqCountW'(RoomLimit);
  assign tmr_req.valid = !tmr_empty;
  assign tmr_req.sid = tmr_head.sid;
  assign tmr_req.kind = tmr_head.kind;
  assign tmr_req.reason = tmr_head.reason;

  mz_fifo #(
      .Width($bits(rtx_req_t)),
      .Depth(ReqDepth)
  ) u_rtx_q (
      .clk  (clk),
      .rst  (rst),
      .push (rtx_push),
      .wdata(rtx_push_data),
      .pop  (rtx_req.valid && rtx_req.ready),
      .rdata(rtx_head),
      .empty(rtx_empty),
      .full (rtx_full),
      .count(rtx_count)
  );

  assign rtx_req.valid = !rtx_empty;
  assign rtx_req.sid   = rtx_head.sid;
  assign rtx_req.seq   = rtx_head.seq;
  assign rtx_req.kind  = rtx_head.kind;
endmodule
