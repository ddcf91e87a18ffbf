// Pending segment facts and commits by session

module mz_tmr_pend
  import mz_pkg::*;
  import mz_tmr_pkg::*;
(
    input logic clk,
    input logic rst,

    // Sessions outside the build are dropped ahead of this module
    /* verilator lint_off UNUSEDSIGNAL */
    input sid_t ack_sid,
    input sid_t commit_sid,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic ack_push,
    input logic ack_una_valid,
    input seq_t ack_snd_una,
    input logic [31:0] ack_peer_wnd,
    input logic ack_dup,
    input logic ack_in_order,
    input logic ack_rst,
    input logic ack_fin,
    input logic commit_push,
    input seq_t commit_snd_nxt,
    input logic commit_data,
    input logic commit_resend,

    input logic [CfgSessions-1:0] busy,
    input logic ack_room,
    input logic pass_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sid_t pass_sid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CfgSessions-1:0] low_block,

    output logic ack_valid,
    output tmr_ack_t ack_head,
    input logic ack_take,
    output logic commit_valid,
    output tmr_commit_t commit_head,
    input logic commit_take,

    output seq_t fact_snd_una,
    output logic [WndW-1:0] fact_peer_wnd,
    output seq_t fact_snd_nxt
);
  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned IdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam logic [FactCountW-1:0] CountMax = '1;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [FactCountW-1:0] count_t;

  function automatic count_t count_up(input count_t count);
    return (count == CountMax) ? count : count + 1'b1;
  endfunction

  // Count in-order segments to the top and keep the parity beyond, which is
  // all the delayed acknowledgment needs
  function automatic count_t order_up(input count_t count);
    return (count == CountMax) ? CountMax - 1'b1 : count + 1'b1;
  endfunction

  // Records
  logic [Sessions-1:0] ack_pend;
  logic [Sessions-1:0] ack_una;
  logic [Sessions-1:0][FactCountW-1:0] ack_advances;
  logic [Sessions-1:0][FactCountW-1:0] ack_early;
  logic [Sessions-1:0][FactCountW-1:0] ack_dups;
  logic [Sessions-1:0][FactCountW-1:0] ack_order;
  logic [Sessions-1:0] ack_rst_seen;
  logic [Sessions-1:0] ack_fin_seen;
  logic [Sessions-1:0] ack_rst_late;
  logic [Sessions-1:0] commit_pend;
  logic [Sessions-1:0] commit_data_seen;
  logic [Sessions-1:0] commit_resend_seen;
  logic [Sessions-1:0] commit_older;
  logic [Sessions-1:0] ack_passed;
  logic [Sessions-1:0] commit_passed;

  logic cand_valid;
  idx_t cand_idx;
  logic cand_commit;

  // Merge each broadcast into its session's record. A record taken in this
  // cycle is cleared first, so a broadcast of that cycle starts the next one.
  always_ff @(posedge clk) begin
    if (rst) begin
      ack_pend <= '0;
      ack_una <= '0;
      ack_advances <= '0;
      ack_early <= '0;
      ack_dups <= '0;
      ack_order <= '0;
      ack_rst_seen <= '0;
      ack_fin_seen <= '0;
      ack_rst_late <= '0;
      commit_pend <= '0;
      commit_data_seen <= '0;
      commit_resend_seen <= '0;
      commit_older <= '0;
      ack_passed <= '0;
      commit_passed <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        logic   ack_here;
        logic   ack_taken;
        logic   rst_wins;
        logic   early_first;
        logic   commit_here;
        logic   commit_taken;
        logic   passed_here;
        logic   ack_left;
        logic   commit_left;
        logic   una_next;
        count_t advances_next;
        count_t early_next;
        count_t dups_next;
        count_t order_next;
        logic   rst_next;
        logic   fin_next;
        logic   rst_late_next;
        logic   data_next;
        logic   resend_next;

        ack_here = ack_push && idx_t'(ack_sid) == idx_t'(s);
        ack_taken = ack_take && cand_idx == idx_t'(s);
        commit_here = commit_push && idx_t'(commit_sid) == idx_t'(s);
        commit_taken = commit_take && cand_idx == idx_t'(s);
        passed_here = pass_valid && idx_t'(pass_sid) == idx_t'(s);

        // Take what the operation used. A RST hands the session back and
        // takes the whole record. Duplicates ahead of an advance go alone,
        // and the duplicates behind the last advance and a RST behind a FIN
        // stay for the next operation.
        rst_wins = ack_rst_seen[s] && !ack_rst_late[s];
        early_first = ack_early[s] != '0 && !rst_wins;

        ack_left = ack_pend[s];
        una_next = ack_una[s];
        advances_next = ack_advances[s];
        early_next = ack_early[s];
        dups_next = ack_dups[s];
        order_next = ack_order[s];
        rst_next = ack_rst_seen[s];
        fin_next = ack_fin_seen[s];
        rst_late_next = ack_rst_late[s];

        if (ack_taken && early_first) begin
          early_next = '0;
        end else if (ack_taken) begin
          ack_left = !rst_wins && ((ack_una[s] && ack_dups[s] != '0) || ack_rst_late[s]);
          una_next = 1'b0;
          advances_next = '0;
          early_next = '0;
          dups_next = (!rst_wins && ack_una[s]) ? ack_dups[s] : '0;
          order_next = '0;
          rst_next = ack_rst_late[s];
          fin_next = 1'b0;
          rst_late_next = 1'b0;
        end

        commit_left = commit_taken ? 1'b0 : commit_pend[s];
        data_next   = commit_taken ? 1'b0 : commit_data_seen[s];
        resend_next = commit_taken ? 1'b0 : commit_resend_seen[s];

        // Merge the broadcast. Duplicates before the first advance are kept
        // apart from those after the last one, and duplicates between two
        // advances are dropped, as an advance restarts the count.
        if (ack_here) begin
          if (ack_una_valid) begin
            advances_next = count_up(advances_next);
            if (!una_next) begin
              early_next = dups_next;
            end
            dups_next = '0;
          end else if (ack_dup) begin
            dups_next = count_up(dups_next);
          end
          if (ack_in_order) begin
            order_next = order_up(order_next);
          end
          una_next = una_next || ack_una_valid;
          rst_late_next = (rst_late_next || fin_next) && (rst_next || ack_rst);
          rst_next = rst_next || ack_rst;
          fin_next = fin_next || ack_fin;
        end

        if (commit_here) begin
          data_next   = data_next || commit_data;
          resend_next = resend_next || commit_resend;
        end

        ack_pend[s] <= ack_left || ack_here;
        ack_una[s] <= una_next;
        ack_advances[s] <= advances_next;
        ack_early[s] <= early_next;
        ack_dups[s] <= dups_next;
        ack_order[s] <= order_next;
        ack_rst_seen[s] <= rst_next;
        ack_fin_seen[s] <= fin_next;
        ack_rst_late[s] <= rst_late_next;
        commit_pend[s] <= commit_left || commit_here;
        commit_data_seen[s] <= data_next;
        commit_resend_seen[s] <= resend_next;

        // Mark the records that a DDR error, visit or install has passed
        if (ack_taken) begin
          ack_passed[s] <= 1'b0;
        end else if (passed_here && ack_pend[s]) begin
          ack_passed[s] <= 1'b1;
        end
        if (commit_taken) begin
          commit_passed[s] <= 1'b0;
        end else if (passed_here && commit_pend[s]) begin
          commit_passed[s] <= 1'b1;
        end

        // Serve the older record of a session first, and segment facts
        // first when both arrive together
        if (commit_here && !commit_left) begin
          commit_older[s] <= !ack_left && !ack_here;
        end else if (ack_here && !ack_left) begin
          commit_older[s] <= commit_left;
        end
      end
    end
  end

  // Fact words, written at every broadcast and read at the pick. The receive
  // path reports its current snd_una with every segment, so the newest word
  // holds the newest advance. A read in the cycle of a write returns the old
  // word, which is the one the taken record holds. Both RAMs go to macros at
  // the full size, where their registers and read multiplexers would
  // outweigh the rest of the unit.
  logic [WndW-1:0] wnd_in;

  assign wnd_in = (ack_peer_wnd[31:WndW-1] != '0) ? {1'b1, {(WndW - 1) {1'b0}}} :
      ack_peer_wnd[WndW-1:0];

  mz_ram_1r1w #(
      .Depth(Sessions),
      .Width(SeqW + WndW),
      .InputRegs(1'b1),
      .FlopBits(RamBitsInFlops / 4)
  ) u_ack_ram (
      .clk(clk),
      .we(ack_push),
      .waddr(idx_t'(ack_sid)),
      .wdata({ack_snd_una, wnd_in}),
      .re(cand_valid),
      .raddr(cand_idx),
      .rdata({fact_snd_una, fact_peer_wnd})
  );

  mz_ram_1r1w #(
      .Depth(Sessions),
      .Width(SeqW),
      .InputRegs(1'b1),
      .FlopBits(RamBitsInFlops / 4)
  ) u_commit_ram (
      .clk(clk),
      .we(commit_push),
      .waddr(idx_t'(commit_sid)),
      .wdata(commit_snd_nxt),
      .re(cand_valid),
      .raddr(cand_idx),
      .rdata(fact_snd_nxt)
  );

  // Hold back the turn of a DDR error or visit while a record of its session
  // has waited behind one already or carries a RST
  assign low_block = (ack_pend & ack_passed) | (commit_pend & commit_passed) |
      (ack_pend & ack_rst_seen & ~ack_rst_late);

  // Pick the lowest session with a record, from registered vectors only:
  // sessions in the pipeline, the one taken in the last cycle and the
  // candidate of this cycle are skipped
  logic [Sessions-1:0] ack_ready;
  logic [Sessions-1:0] commit_first;
  logic [Sessions-1:0] eligible;
  logic [Sessions-1:0] first_hot;
  logic [Sessions-1:0] cand_hot;
  logic [Sessions-1:0] taken_hot;
  logic found;
  idx_t first;

  always_comb begin
    ack_ready = ack_room ? ack_pend : '0;
    commit_first = commit_pend & (~ack_ready | commit_older);
    eligible = (ack_ready | commit_pend) & ~busy & ~taken_hot & ~(cand_valid ? cand_hot : '0);

    found = 1'b0;
    first = '0;
    first_hot = '0;
    for (int s = Sessions - 1; s >= 0; s--) begin
      if (eligible[s]) begin
        found = 1'b1;
        first = idx_t'(s);
        first_hot = '0;
        first_hot[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cand_valid <= 1'b0;
      taken_hot  <= '0;
    end else begin
      cand_valid <= found;
      taken_hot  <= (ack_take || commit_take) ? cand_hot : '0;
    end
  end

  always_ff @(posedge clk) begin
    cand_idx <= first;
    cand_hot <= first_hot;
    cand_commit <= |(first_hot & commit_first);
  end

  // Present the candidate's flags; the words follow from the RAMs
  logic cand_rst_wins;

  always_comb begin
    cand_rst_wins = ack_rst_seen[cand_idx] && !ack_rst_late[cand_idx];
    ack_head = '0;
    ack_head.sid = sid_t'(cand_idx);
    if (ack_early[cand_idx] != '0 && !cand_rst_wins) begin
      ack_head.dups = ack_early[cand_idx];
    end else begin
      ack_head.una_valid = ack_una[cand_idx];
      ack_head.advances = ack_advances[cand_idx];
      ack_head.dups = ack_una[cand_idx] ? '0 : ack_dups[cand_idx];
      ack_head.in_order = ack_order[cand_idx];
      ack_head.rst = cand_rst_wins;
      ack_head.fin = ack_fin_seen[cand_idx];
    end

    commit_head = '0;
    commit_head.sid = sid_t'(cand_idx);
    commit_head.data = commit_data_seen[cand_idx];
    commit_head.resend = commit_resend_seen[cand_idx];
  end

  assign ack_valid = cand_valid && !cand_commit;
  assign commit_valid = cand_valid && cand_commit;
endmodule
