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
    input logic [$clog2(InQueueDepth + 1)-1:0] inst_count,
    input logic ack_push,
    input sid_t ack_sid,
    input logic ack_una_valid,
    input seq_t ack_snd_una,
    input logic [31:0] ack_peer_wnd,
    input logic ack_dup,
    input logic ack_in_order,
    input logic ack_rst,
    input logic ack_fin,
    input logic commit_push,
    input sid_t commit_sid,
    input seq_t commit_snd_nxt,
    input logic commit_data,
    input logic commit_resend,
    input logic ack_take,
    // The words of a taken record come from the fact RAMs
    /* verilator lint_off UNUSEDSIGNAL */
    input tmr_ack_t ack_head,
    input logic commit_take,
    input tmr_commit_t commit_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_t fact_snd_una,
    input logic [WndW-1:0] fact_peer_wnd,
    input seq_t fact_snd_nxt,
    input logic ack_room,
    input logic tmr_room,
    input logic err_valid,
    input logic err_take,
    input logic visit_valid,
    input logic visit_take,
    input logic issue,
    input sid_t issue_sid,
    input logic retire,
    input sid_t retire_sid
);
  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned IdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned CountMax = (1 << FactCountW) - 1;
  // Waits in cycles: spans from one pick of a session to the next, and one
  // pick of every other session
  localparam int unsigned Span = PipeDepth + 2;
  localparam int unsigned RstWaitLimit = 3 * Span + Sessions;
  localparam int unsigned RecordWaitLimit = 4 * Span + Sessions;
  localparam int unsigned ErrWaitLimit = 4 * Span + Sessions;
  localparam int unsigned VisitWaitLimit = 6 * Span + Sessions;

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

  // Broadcast inputs cannot be held, so the install queue must never overflow
  a_inst_room :
  assert property (@(posedge clk) disable iff (rst) inst_push |-> !inst_full || inst_take)
  else $error("mz_tmr: install lost, queue full");

  c_inst_backlog :
  cover property (@(posedge clk) disable iff (rst) inst_count >= 2);

  // Keep every broadcast since the last pick of its session, unmerged, and
  // compare each pick against it
  logic [Sessions-1:0] exp_ack_pend;
  logic [Sessions-1:0] exp_una;
  seq_t exp_snd_una[Sessions];
  logic [31:0] exp_peer_wnd[Sessions];
  int unsigned exp_early[Sessions];
  int unsigned exp_dups[Sessions];
  int unsigned exp_advances[Sessions];
  int unsigned exp_in_order[Sessions];
  logic [Sessions-1:0] exp_rst;
  logic [Sessions-1:0] exp_fin;
  logic [Sessions-1:0] exp_rst_late;
  logic [Sessions-1:0] exp_commit_pend;
  seq_t exp_snd_nxt[Sessions];
  logic [Sessions-1:0] exp_data;
  logic [Sessions-1:0] exp_resend;
  int unsigned exp_commits[Sessions];
  int unsigned ack_wait[Sessions];
  int unsigned rst_wait[Sessions];
  int unsigned commit_wait[Sessions];
  logic ack_late;
  logic rst_late;
  logic commit_late;

  logic ack_bad;
  logic commit_bad;
  logic dups_lost;
  logic words_due;
  logic una_due;
  seq_t una_want;
  logic [31:0] wnd_want;
  logic nxt_due;
  seq_t nxt_want;
  logic words_check;
  logic una_check;
  seq_t una_check_want;
  logic [31:0] wnd_check_want;
  logic nxt_check;
  seq_t nxt_check_want;
  logic [Sessions-1:0] una_known;
  seq_t una_last[Sessions];
  logic una_moved;
  logic merged_ack;
  logic merged_commit;

  function automatic logic [WndW-1:0] wnd_kept(input logic [31:0] wnd);
    return (wnd >= 32'(1 << (WndW - 1))) ? WndW'(1 << (WndW - 1)) : WndW'(wnd);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      exp_ack_pend <= '0;
      exp_una <= '0;
      exp_rst <= '0;
      exp_fin <= '0;
      exp_rst_late <= '0;
      exp_commit_pend <= '0;
      exp_data <= '0;
      exp_resend <= '0;
      ack_bad <= 1'b0;
      commit_bad <= 1'b0;
      dups_lost <= 1'b0;
      words_due <= 1'b0;
      nxt_due <= 1'b0;
      merged_ack <= 1'b0;
      merged_commit <= 1'b0;
      ack_late <= 1'b0;
      rst_late <= 1'b0;
      commit_late <= 1'b0;
      words_check <= 1'b0;
      nxt_check <= 1'b0;
      una_known <= '0;
      una_moved <= 1'b0;
      for (int s = 0; s < Sessions; s++) begin
        exp_dups[s] <= 0;
        exp_early[s] <= 0;
        exp_advances[s] <= 0;
        exp_commits[s] <= 0;
        exp_in_order[s] <= 0;
        ack_wait[s] <= 0;
        rst_wait[s] <= 0;
        commit_wait[s] <= 0;
      end
    end else begin
      ack_bad <= 1'b0;
      commit_bad <= 1'b0;
      dups_lost <= 1'b0;
      words_due <= 1'b0;
      nxt_due <= 1'b0;
      merged_ack <= 1'b0;
      merged_commit <= 1'b0;

      // Compare the words two cycles after the take, when the fact RAMs
      // deliver them
      words_check <= words_due;
      una_check <= una_due;
      una_check_want <= una_want;
      wnd_check_want <= wnd_want;
      nxt_check <= nxt_due;
      nxt_check_want <= nxt_want;

      // Track the last advance of each session since its install
      una_moved <= 1'b0;
      if (install_valid && 32'(install_sid) < Sessions) begin
        una_known[IdxW'(install_sid)] <= 1'b0;
      end
      if (ack_push && 32'(ack_sid) < Sessions) begin
        if (ack_una_valid) begin
          una_known[IdxW'(ack_sid)] <= 1'b1;
          una_last[IdxW'(ack_sid)]  <= ack_snd_una;
        end else begin
          una_moved <= una_known[IdxW'(ack_sid)] && ack_snd_una != una_last[IdxW'(ack_sid)];
        end
      end

      // Check a taken record of segment facts
      if (ack_take) begin
        automatic logic [IdxW-1:0] s = IdxW'(ack_head.sid);
        automatic logic rst_wins = exp_rst[s] && !exp_rst_late[s];
        automatic logic early_first = exp_early[s] != 0 && !rst_wins;
        if (early_first) begin
          ack_bad <= !exp_ack_pend[s] || ack_head.una_valid || ack_head.rst || ack_head.fin
              || ack_head.in_order != '0 || 32'(ack_head.dups) != exp_early[s];
          dups_lost <= exp_early[s] > CountMax;
          exp_early[s] <= 0;
        end else begin
          ack_bad <= !exp_ack_pend[s] || ack_head.una_valid != exp_una[s]
              || ack_head.rst != rst_wins || ack_head.fin != exp_fin[s]
              || 32'(ack_head.dups) != (exp_una[s] ? 0 : exp_dups[s])
              || ack_head.advances != FactCountW'((exp_advances[s] > CountMax) ? CountMax : exp_advances[s])
              || 32'(ack_head.in_order) != ((exp_in_order[s] <= CountMax) ? exp_in_order[s] :
                 CountMax - 1 + exp_in_order[s] % 2);
          dups_lost <= !exp_una[s] && exp_dups[s] > CountMax;
          merged_ack <= exp_advances[s] + exp_dups[s] + exp_in_order[s] >= 2;
          exp_ack_pend[s] <= !rst_wins && ((exp_una[s] && exp_dups[s] != 0) || exp_rst_late[s]);
          exp_una[s] <= 1'b0;
          exp_advances[s] <= 0;
          exp_early[s] <= 0;
          exp_dups[s] <= (!rst_wins && exp_una[s]) ? exp_dups[s] : 0;
          exp_in_order[s] <= 0;
          exp_rst[s] <= exp_rst_late[s];
          exp_fin[s] <= 1'b0;
          exp_rst_late[s] <= 1'b0;
        end
        words_due <= 1'b1;
        una_due   <= !early_first && exp_una[s];
        una_want  <= exp_snd_una[s];
        wnd_want  <= exp_peer_wnd[s];
      end

      // Check a taken record of commits
      if (commit_take) begin
        automatic logic [IdxW-1:0] s = IdxW'(commit_head.sid);
        commit_bad <= !exp_commit_pend[s] || commit_head.data != exp_data[s]
            || commit_head.resend != exp_resend[s];
        merged_commit <= exp_commits[s] >= 2;
        exp_commits[s] <= 0;
        nxt_due <= 1'b1;
        nxt_want <= exp_snd_nxt[s];
        exp_commit_pend[s] <= 1'b0;
        exp_data[s] <= 1'b0;
        exp_resend[s] <= 1'b0;
      end

      // Record each broadcast after the take of its cycle
      if (ack_push && 32'(ack_sid) < Sessions) begin
        automatic logic [IdxW-1:0] s = IdxW'(ack_sid);
        automatic logic taken = ack_take && IdxW'(ack_head.sid) == IdxW'(ack_sid);
        automatic logic rst_wins = exp_rst[s] && !exp_rst_late[s];
        automatic logic early_first = exp_early[s] != 0 && !rst_wins;
        automatic logic whole = taken && !early_first;
        automatic logic una_before = !whole && exp_una[s];
        automatic int unsigned advances_before = whole ? 0 : exp_advances[s];
        automatic int unsigned early_before = taken ? 0 : exp_early[s];
        automatic int unsigned dups_before = exp_dups[s];
        automatic int unsigned order_before = whole ? 0 : exp_in_order[s];
        automatic logic rst_before = whole ? exp_rst_late[s] : exp_rst[s];
        automatic logic fin_before = !whole && exp_fin[s];
        automatic logic late_before = !whole && exp_rst_late[s];
        if (whole && (rst_wins || !exp_una[s])) begin
          dups_before = 0;
        end
        exp_ack_pend[s] <= 1'b1;
        exp_una[s] <= una_before || ack_una_valid;
        exp_advances[s] <= advances_before + (ack_una_valid ? 1 : 0);
        exp_early[s] <= (ack_una_valid && !una_before) ? dups_before : early_before;
        exp_dups[s] <= ack_una_valid ? 0 : dups_before + (ack_dup ? 1 : 0);
        exp_in_order[s] <= order_before + (ack_in_order ? 1 : 0);
        exp_rst[s] <= rst_before || ack_rst;
        exp_fin[s] <= fin_before || ack_fin;
        exp_rst_late[s] <= (late_before || fin_before) && (rst_before || ack_rst);
        exp_peer_wnd[s] <= ack_peer_wnd;
        if (ack_una_valid) begin
          exp_snd_una[s] <= ack_snd_una;
        end
      end

      if (commit_push && 32'(commit_sid) < Sessions) begin
        automatic logic [IdxW-1:0] s = IdxW'(commit_sid);
        automatic logic taken = commit_take && IdxW'(commit_head.sid) == IdxW'(commit_sid);
        exp_commit_pend[s] <= 1'b1;
        exp_data[s] <= (!taken && exp_data[s]) || commit_data;
        exp_resend[s] <= (!taken && exp_resend[s]) || commit_resend;
        exp_snd_nxt[s] <= commit_snd_nxt;
        exp_commits[s] <= (taken ? 0 : exp_commits[s]) + 1;
      end

      // Count the cycles a record waits, those of segment facts with room
      // to go, and those since a RST joined it on their own
      ack_late <= 1'b0;
      rst_late <= 1'b0;
      commit_late <= 1'b0;
      for (int s = 0; s < Sessions; s++) begin
        automatic logic ack_taken = ack_take && 32'(IdxW'(ack_head.sid)) == s;
        if (ack_wait[s] > RecordWaitLimit) begin
          ack_late <= 1'b1;
        end
        if (rst_wait[s] > RstWaitLimit) begin
          rst_late <= 1'b1;
        end
        if (commit_wait[s] > RecordWaitLimit) begin
          commit_late <= 1'b1;
        end
        if (!exp_ack_pend[s] || ack_taken) begin
          ack_wait[s] <= 0;
        end else if (ack_room) begin
          ack_wait[s] <= ack_wait[s] + 1;
        end
        if (!exp_ack_pend[s] || !exp_rst[s] || exp_rst_late[s] || ack_taken) begin
          rst_wait[s] <= 0;
        end else if (ack_room) begin
          rst_wait[s] <= rst_wait[s] + 1;
        end
        if (!exp_commit_pend[s] || (commit_take && 32'(IdxW'(commit_head.sid)) == s)) begin
          commit_wait[s] <= 0;
        end else begin
          commit_wait[s] <= commit_wait[s] + 1;
        end
      end
    end
  end

  // Count the cycles a DDR error and a visit wait once presented, the error
  // while its request can queue and the visit while records can go
  int unsigned err_wait;
  int unsigned visit_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      err_wait   <= 0;
      visit_wait <= 0;
    end else begin
      if (!err_valid || err_take) begin
        err_wait <= 0;
      end else if (tmr_room) begin
        err_wait <= err_wait + 1;
      end
      if (!visit_valid || visit_take) begin
        visit_wait <= 0;
      end else if (ack_room) begin
        visit_wait <= visit_wait + 1;
      end
    end
  end

  // Every fact reaches the pipeline: the flags at the pick, the words from the
  // fact RAMs a cycle later
  a_ack_room :
  assert property (@(posedge clk) disable iff (rst) !ack_bad)
  else $error("mz_tmr: segment facts lost or changed in their session record");

  a_ack_words :
  assert property (@(posedge clk) disable iff (rst)
      words_check |-> (!una_check || fact_snd_una == una_check_want) && fact_peer_wnd == wnd_kept(
      wnd_check_want
  ))
  else $error("mz_tmr: snd_una or window of a session record is not the newest");

  // The fact RAM keeps one snd_una word for every segment, which holds the
  // newest advance only while a segment without one repeats it
  a_ack_una_steady :
  assert property (@(posedge clk) disable iff (rst) !una_moved)
  else $error("mz_tmr: a segment without an advance reports another snd_una");

  a_ack_dups :
  assert property (@(posedge clk) disable iff (rst) !dups_lost)
  else $error("mz_tmr: more duplicate ACKs than a session record counts");

  a_commit_room :
  assert property (@(posedge clk) disable iff (rst) !commit_bad && (!nxt_check || fact_snd_nxt == nxt_check_want))
  else $error("mz_tmr: commit lost or changed in its session record");

  // A record leaves within four spans of its session: the operation in
  // flight, the one turn of a DDR error or visit, the older record of the
  // other kind and its own. A record of segment facts counts only while the
  // request queues have room.
  a_ack_wait :
  assert property (@(posedge clk) disable iff (rst) !ack_late)
  else $error("mz_tmr: a record of segment facts waits too long");

  a_commit_wait :
  assert property (@(posedge clk) disable iff (rst) !commit_late)
  else $error("mz_tmr: a record of commits waits too long");

  // No turn passes a RST, so it waits for the operation in flight, an older
  // commit record and its own pick only
  a_rst_wait :
  assert property (@(posedge clk) disable iff (rst) !rst_late)
  else $error("mz_tmr: a record with a RST waits too long");

  // A DDR error waits for the operation in flight, at most two records that
  // a visit has passed and one more record. A visit may wait, beyond that,
  // for a record ahead of its turn, the DDR error's turn and the records
  // that turn passed.
  a_err_wait :
  assert property (@(posedge clk) disable iff (rst) err_wait <= ErrWaitLimit)
  else $error("mz_tmr: a DDR error waits too long");

  a_visit_wait :
  assert property (@(posedge clk) disable iff (rst) visit_wait <= VisitWaitLimit)
  else $error("mz_tmr: a visit waits too long");

  // The arbiter takes one source a cycle, so no take drops its head unused
  a_one_take :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {inst_take, ack_take, commit_take, err_take, visit_take}
  ))
  else $error("mz_tmr: two sources taken in one cycle");

  c_ack_backlog :
  cover property (@(posedge clk) disable iff (rst) merged_ack);

  c_commit_backlog :
  cover property (@(posedge clk) disable iff (rst) merged_commit);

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
    .inst_count(inst_count),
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
    .ack_take(ack_take),
    .ack_head(ack_head),
    .commit_take(commit_take),
    .commit_head(commit_head),
    .fact_snd_una(fact_snd_una),
    .fact_peer_wnd(fact_peer_wnd),
    .fact_snd_nxt(fact_snd_nxt),
    .ack_room(ack_room),
    .tmr_room(tmr_room),
    .err_valid(err_valid),
    .err_take(err_take),
    .visit_valid(visit_valid),
    .visit_take(visit_take),
    .issue(u_state.issue),
    .issue_sid(u_state.op0.sid),
    .retire(u_state.c8_valid),
    .retire_sid(u_state.c8.sid)
);
