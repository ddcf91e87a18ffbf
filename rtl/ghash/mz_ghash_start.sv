// Build requests and the start of each build

module mz_ghash_start
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned GroupW = (CfgTemplates < 32) ? CfgTemplates : 32,
    localparam int unsigned Groups = CfgTemplates / GroupW,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned MemberW = (GroupW > 1) ? $clog2(GroupW) : 1,
    localparam int unsigned RecSlots = 2 * CfgSessions,
    localparam int unsigned RecSlotW = SessW + 1,
    localparam int unsigned OwedW = 5,
    localparam int unsigned PickMembers = (RecSlots < 8) ? RecSlots : 8,
    localparam int unsigned PickGroups = RecSlots / PickMembers,
    localparam int unsigned PickMemberW = $clog2(PickMembers),
    localparam int unsigned PickGroupW = (PickGroups > 1) ? $clog2(PickGroups) : 1
) (
    input logic clk,
    input logic rst,

    // Template state
    input logic [CfgTemplates-1:0] tmpl_busy,
    input logic [CfgTemplates-1:0] busy_q,
    input logic [CfgTemplates-1:0] tmpl_loaded,
    input logic [CfgTemplates-1:0] part_valid,
    input logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid,
    input logic p2_keep,
    input logic [SessW-1:0] p2_sid,

    // Session events and state
    input logic ev_inst,
    input logic [SessW-1:0] ev_inst_sid,
    input logic ev_inst_active,
    input logic ev_clear,
    input logic [SessW-1:0] ev_clear_sid,
    input logic ev_clear_slot,
    input logic built_current,
    input logic [SessW-1:0] ev_built_sid,
    input logic ev_built_slot,
    input rec_t ev_built_rec,
    input logic grow,
    input logic [SessW-1:0] grow_sid,
    input logic [CfgSessions-1:0][1:0] ks_ready,
    input logic [CfgSessions-1:0] sess_ok,

    // Contexts and their scans
    input logic [BuildContexts-1:0] ctx_busy,
    input logic [BuildContexts-1:0] ctx_quiet,
    input logic [BuildContexts-1:0][SessW-1:0] ctx_sid,
    input logic [BuildContexts-1:0] ctx_slot,
    input logic [BuildContexts-1:0] scan_pend,
    input logic [BuildContexts-1:0][OwedW-1:0] owed,
    input logic scan_out,
    input logic [CtxW-1:0] scan_ctx,
    input logic desc_q,
    input logic [CtxW-1:0] desc_ctx_q,

    // Build start
    output logic start_valid,
    output logic start_capture,
    output logic [SessW-1:0] start_sid,
    output logic start_slot,
    output logic [CtxW-1:0] free_ctx,
    output logic start_read_q,
    output logic [CtxW-1:0] start_ctx_q,
    output rec_t rec_rdata,
    output logic [BuildContexts-1:0] ctx_kill,
    output logic [BuildContexts-1:0] ctx_release
);
  logic [RecSlots-1:0] build_req;
  logic [RecSlots-1:0] build_cand;
  logic [PickGroups-1:0] pick_group_any;
  logic [PickGroups-1:0][PickMemberW-1:0] pick_group_low;
  logic [PickGroupW-1:0] pick_group;
  logic [RecSlotW-1:0] build_pick;
  logic build_pick_any;
  logic [RecSlotW-1:0] build_pick_q;
  logic build_pick_valid_q;
  logic [GroupIdxW-1:0] arm_group;
  logic [GroupW-1:0] arm_match;
  logic [GroupW-1:0] arm_lowest;
  logic [MemberW-1:0] arm_member;
  logic arm_take;
  logic arm_take_q;
  logic [GroupIdxW-1:0] arm_group_q;
  logic [GroupW-1:0] arm_lowest_q;
  logic [TmplIdxW-1:0] arm_tmpl_q;
  logic arm_q;
  logic [SessW-1:0] arm_sid_q;
  logic free_any;
  logic [CfgTemplates-1:0] arm_pend;

  // Newly armed templates ask for builds of both records of their session,
  // or their template part does when it is written
  always_ff @(posedge clk) begin
    if (rst) begin
      arm_pend <= '0;
    end else begin
      for (int t = 0; t < CfgTemplates; t++) begin
        arm_pend[t] <= (arm_pend[t] || (tmpl_busy[t] && !busy_q[t])) && tmpl_busy[t]
            && !(arm_take_q && arm_group_q == GroupIdxW'(t / GroupW) && arm_lowest_q[t%GroupW]);
      end
    end
  end

  // Pick one pending template of the group, then look it up a cycle later.
  // The group stays while it has picks, so the pick in flight is masked.
  assign arm_match  = arm_pend[GroupW*arm_group+:GroupW] & ~(arm_take_q ? arm_lowest_q : '0);
  assign arm_lowest = arm_match & (~arm_match + 1'b1);

  always_comb begin
    arm_member = '0;
    for (int i = 0; i < GroupW; i++) begin
      if (arm_lowest[i]) begin
        arm_member = arm_member | MemberW'(i);
      end
    end
  end

  assign arm_take = arm_match != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      arm_group <= '0;
      arm_take_q <= 1'b0;
      arm_q <= 1'b0;
    end else begin
      arm_take_q <= arm_take;
      arm_q <= arm_take_q && tmpl_loaded[arm_tmpl_q] && part_valid[arm_tmpl_q];
      if (!arm_take) begin
        arm_group <= (Groups > 1) ? arm_group + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    arm_group_q <= arm_group;
    arm_lowest_q <= arm_lowest;
    arm_tmpl_q <= TmplIdxW'({arm_group, arm_member});
    arm_sid_q <= tmpl_sid[arm_tmpl_q];
  end

  // Build requests wait here until a context is free
  always_ff @(posedge clk) begin
    if (rst) begin
      build_req <= '0;
    end else begin
      if (start_valid && !start_capture) begin
        build_req[{start_sid, start_slot}] <= 1'b0;
      end
      if (arm_q) begin
        build_req[{arm_sid_q, 1'b0}] <= 1'b1;
        build_req[{arm_sid_q, 1'b1}] <= 1'b1;
      end
      if (p2_keep) begin
        build_req[{p2_sid, 1'b0}] <= 1'b1;
        build_req[{p2_sid, 1'b1}] <= 1'b1;
      end
      if (grow) begin
        build_req[{grow_sid, 1'b0}] <= 1'b1;
        build_req[{grow_sid, 1'b1}] <= 1'b1;
      end
      if (ev_clear) begin
        build_req[{ev_clear_sid, ev_clear_slot}] <= !free_any;
      end
      if (ev_inst && !ev_inst_active) begin
        build_req[{ev_inst_sid, 1'b0}] <= 1'b0;
        build_req[{ev_inst_sid, 1'b1}] <= 1'b0;
      end
    end
  end

  // Pick a waiting build whose record is in the buffer, a cycle ahead
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      build_cand[2*s+:2] = build_req[2*s+:2] & ks_ready[s] & {2{sess_ok[s]}};
    end
  end

  assign build_pick_any = build_cand != '0;

  // Lowest requesting slot of each group of eight, then the lowest group
  always_comb begin
    for (int g = 0; g < PickGroups; g++) begin
      pick_group_any[g] = build_cand[PickMembers*g+:PickMembers] != '0;
      pick_group_low[g] = '0;
      for (int i = PickMembers - 1; i >= 0; i--) begin
        if (build_cand[PickMembers*g+i]) begin
          pick_group_low[g] = PickMemberW'(i);
        end
      end
    end
    pick_group = '0;
    for (int g = PickGroups - 1; g >= 0; g--) begin
      if (pick_group_any[g]) begin
        pick_group = PickGroupW'(g);
      end
    end
    build_pick = RecSlotW'({pick_group, pick_group_low[pick_group]});
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      build_pick_valid_q <= 1'b0;
    end else begin
      build_pick_valid_q <= build_pick_any && !start_read_q;
    end
  end

  always_ff @(posedge clk) begin
    build_pick_q <= build_pick;
  end

  // A clear starts a capture build at once, otherwise a waiting build starts
  always_comb begin
    free_any = 1'b0;
    free_ctx = '0;
    for (int c = BuildContexts - 1; c >= 0; c--) begin
      if (!ctx_busy[c]) begin
        free_any = 1'b1;
        free_ctx = CtxW'(c);
      end
    end
  end

  always_comb begin
    start_capture = ev_clear && free_any;
    start_valid = start_capture;
    start_sid = ev_clear_sid;
    start_slot = ev_clear_slot;
    if (!start_capture && !start_read_q && build_pick_valid_q && free_any
        && build_cand[build_pick_q]
        && !(ev_clear && ev_clear_sid == build_pick_q[RecSlotW-1:1])
        && !(ev_inst && ev_inst_sid == build_pick_q[RecSlotW-1:1])) begin
      start_valid = 1'b1;
      start_sid   = build_pick_q[RecSlotW-1:1];
      start_slot  = build_pick_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      start_read_q <= 1'b0;
    end else begin
      start_read_q <= start_valid && !start_capture;
    end
  end

  always_ff @(posedge clk) begin
    start_ctx_q <= free_ctx;
  end

  // Record numbers of the built slots, for builds that read the buffer
  mz_ram_1r1w #(
      .Depth(RecSlots),
      .Width(RecW)
  ) u_rec (
      .clk(clk),
      .we(built_current),
      .waddr({ev_built_sid, ev_built_slot}),
      .wdata(ev_built_rec),
      .re(start_valid && !start_capture),
      .raddr({start_sid, start_slot}),
      .rdata(rec_rdata)
  );

  // Clears and installs void the builds of their record or session. A grown
  // span voids the session's builds too, because a build that reads the
  // buffer may have read blocks past the old span, and both records are
  // built again once their extensions are written. A context is freed once
  // its scan has ended and every listed template is written, even when its
  // chain is not complete, so that builds of short templates hold it only
  // as long as their own chain steps.
  always_comb begin
    for (int c = 0; c < BuildContexts; c++) begin
      ctx_kill[c] = (ev_clear && ctx_sid[c] == ev_clear_sid && ctx_slot[c] == ev_clear_slot)
          || (ev_inst && ctx_sid[c] == ev_inst_sid) || (grow && ctx_sid[c] == grow_sid);
      ctx_release[c] = ctx_busy[c] && ctx_quiet[c] && !scan_pend[c] && owed[c] == '0
          && !(scan_out && scan_ctx == CtxW'(c)) && !(desc_q && desc_ctx_q == CtxW'(c))
          && !(start_valid && free_ctx == CtxW'(c));
    end
  end
endmodule
