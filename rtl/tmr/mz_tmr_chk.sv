// Timer unit checker

module mz_tmr_chk
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic install_valid,
    input sid_t install_sid,
    input logic install_active,
    input logic [15:0] install_mss,
    input logic [7:0] install_floor_segs,
    input logic tmr_valid,
    input logic tmr_ready,
    input sid_t tmr_sid,
    input tmr_req_e tmr_kind,
    input handback_reason_e tmr_reason,
    input logic cwnd_valid,
    input sid_t cwnd_sid,
    input logic [31:0] cwnd,
    input logic rtx_valid,
    input logic rtx_ready,
    input sid_t rtx_sid,
    input seq_t rtx_seq,
    input rtx_kind_e rtx_kind,
    input logic inst_push,
    input logic inst_full,
    input logic inst_take,
    input logic ack_push,
    input logic ack_full,
    input logic ack_take,
    input logic commit_push,
    input logic commit_full,
    input logic commit_take,
    input logic [$clog2(InQueueDepth + 1)-1:0] ack_count,
    input logic [$clog2(InQueueDepth + 1)-1:0] commit_count,
    input logic [$clog2(InQueueDepth + 1)-1:0] inst_count,
    input logic issue,
    input sid_t issue_sid,
    input logic retire,
    input sid_t retire_sid
);
  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned IdxW = (Sessions > 1) ? $clog2(Sessions) : 1;

  // Handshakes of both request channels
  mz_hs_chk #(
      .Width(SidW + 3 + 4),
      .Name ("tmr_req")
  ) u_tmr_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(tmr_valid),
      .ready(tmr_ready),
      .data ({tmr_sid, tmr_kind, tmr_reason})
  );

  mz_hs_chk #(
      .Width(SidW + SeqW + 1),
      .Name ("rtx_req")
  ) u_rtx_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(rtx_valid),
      .ready(rtx_ready),
      .data ({rtx_sid, rtx_seq, rtx_kind})
  );

  // Broadcast inputs cannot be held, so their queues must never overflow
  a_inst_room :
  assert property (@(posedge clk) disable iff (rst) inst_push |-> !inst_full || inst_take)
  else $error("mz_tmr: install lost, queue full");

  a_ack_room :
  assert property (@(posedge clk) disable iff (rst) ack_push |-> !ack_full || ack_take)
  else $error("mz_tmr: segment facts lost, queue full");

  a_commit_room :
  assert property (@(posedge clk) disable iff (rst) commit_push |-> !commit_full || commit_take)
  else $error("mz_tmr: commit lost, queue full");

  c_ack_backlog :
  cover property (@(posedge clk) disable iff (rst) ack_count >= 2);

  c_commit_backlog :
  cover property (@(posedge clk) disable iff (rst) commit_count >= 2);

  c_inst_backlog :
  cover property (@(posedge clk) disable iff (rst) inst_count >= 2);

  // Nothing leaves before the state is cleared
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !tmr_valid && !rtx_valid && !cwnd_valid)
  else $error("mz_tmr: request before init_done");

  a_init_done_held :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done)
  else $error("mz_tmr: init_done fell");

  // Track each session's floor, handback and pipeline occupancy
  logic [31:0] floor_bytes[Sessions];
  logic [Sessions-1:0] handed_back;
  logic [Sessions-1:0] fin_back;
  int unsigned in_flight[Sessions];
  logic handback_twice;
  logic flight_overlap;

  always_ff @(posedge clk) begin
    if (rst) begin
      handed_back <= '0;
      fin_back <= '0;
      handback_twice <= 1'b0;
      flight_overlap <= 1'b0;
      for (int s = 0; s < Sessions; s++) begin
        in_flight[s]   <= 0;
        floor_bytes[s] <= '0;
      end
    end else begin
      handback_twice <= 1'b0;
      flight_overlap <= 1'b0;

      // A FIN drains, so one stopping request may still follow it
      if (tmr_valid && tmr_ready && tmr_kind == TMR_HANDBACK && 32'(tmr_sid) < Sessions) begin
        if (tmr_reason == HB_FIN) begin
          fin_back[IdxW'(tmr_sid)] <= 1'b1;
          handback_twice <= handed_back[IdxW'(tmr_sid)] || fin_back[IdxW'(tmr_sid)];
        end else begin
          handed_back[IdxW'(tmr_sid)] <= 1'b1;
          handback_twice <= handed_back[IdxW'(tmr_sid)];
        end
      end
      if (install_valid && install_active && 32'(install_sid) < Sessions) begin
        handed_back[IdxW'(install_sid)] <= 1'b0;
        fin_back[IdxW'(install_sid)] <= 1'b0;
        floor_bytes[IdxW'(install_sid)] <= 32'(install_floor_segs) * 32'(install_mss);
      end

      for (int s = 0; s < Sessions; s++) begin
        in_flight[s] <= in_flight[s] + ((issue && 32'(issue_sid) == s) ? 1 : 0) -
            ((retire && 32'(retire_sid) == s) ? 1 : 0);
        if (issue && 32'(issue_sid) == s && in_flight[s] != 0 && !(retire && retire_sid == issue_sid)) begin
          flight_overlap <= 1'b1;
        end
      end
    end
  end

  a_one_handback :
  assert property (@(posedge clk) disable iff (rst) !handback_twice)
  else $error("mz_tmr: second handback request without a new install");

  a_one_op_per_session :
  assert property (@(posedge clk) disable iff (rst) !flight_overlap)
  else $error("mz_tmr: two operations on one session in the pipeline");

  a_cwnd_floor :
  assert property (@(posedge clk) disable iff (rst)
      cwnd_valid && 32'(cwnd_sid) < Sessions |-> cwnd >= floor_bytes[IdxW'(cwnd_sid)] && cwnd != '0)
  else $error("mz_tmr: congestion window below the floor");
endmodule

bind mz_tmr mz_tmr_chk u_mz_tmr_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .install_valid(install.valid),
    .install_sid(install.sid),
    .install_active(install.active),
    .install_mss(inst_w0.mss),
    .install_floor_segs(inst_w0.cwnd_floor),
    .tmr_valid(tmr_req.valid),
    .tmr_ready(tmr_req.ready),
    .tmr_sid(tmr_req.sid),
    .tmr_kind(tmr_req.kind),
    .tmr_reason(tmr_req.reason),
    .cwnd_valid(tmr_req.cwnd_valid),
    .cwnd_sid(tmr_req.cwnd_sid),
    .cwnd(tmr_req.cwnd),
    .rtx_valid(rtx_req.valid),
    .rtx_ready(rtx_req.ready),
    .rtx_sid(rtx_req.sid),
    .rtx_seq(rtx_req.seq),
    .rtx_kind(rtx_req.kind),
    .inst_push(inst4_valid),
    .inst_full(inst_full),
    .inst_take(inst_take),
    .ack_push(ack_push),
    .ack_full(ack_full),
    .ack_take(ack_take),
    .commit_push(commit_push),
    .commit_full(commit_full),
    .commit_take(commit_take),
    .ack_count(ack_count),
    .commit_count(commit_count),
    .inst_count(inst_count),
    .issue(u_state.issue),
    .issue_sid(u_state.op0.sid),
    .retire(u_state.c8_valid),
    .retire_sid(u_state.c8.sid)
);
