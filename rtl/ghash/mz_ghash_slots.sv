// Slot table of the armed templates

module mz_ghash_slots
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned SlotAddrW = TmplIdxW + 1,
    localparam int unsigned GroupW = (CfgTemplates < 32) ? CfgTemplates : 32,
    localparam int unsigned Groups = CfgTemplates / GroupW,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned MemberW = (GroupW > 1) ? $clog2(GroupW) : 1,
    // A template index split into group and member, one bit wider than the
    // index when a single group holds every template
    localparam int unsigned SplitIdxW = GroupIdxW + MemberW
) (
    input logic clk,
    input logic rst,

    // Template state and events
    input logic [CfgTemplates-1:0] tmpl_busy,
    input logic [CfgTemplates-1:0] busy_q,
    input logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid,
    input logic [CfgTemplates-1:0][LoadW-1:0] load_count,
    input logic ev_clear,
    input logic [SessW-1:0] ev_clear_sid,
    input logic ev_clear_slot,
    input logic inst_apply,
    input logic [CfgTemplates-1:0] inst_mask,
    input logic ev_load,
    input logic [TmplIdxW-1:0] ev_load_tmpl,
    input logic [TmplIdxW-1:0] ev_load_tmpl_q,
    input logic load_apply,
    input logic [Groups-1:0] load_group,
    input logic [2*GroupW-1:0] load_member,
    input logic [BuildContexts-1:0] ctx_killed,
    input logic [BuildContexts-1:0] ctx_slot,

    // Finished slots from the pass
    input logic pass_slot_we,
    input logic pass_slot_drop,
    input logic [CtxW-1:0] pass_slot_ctx,
    input logic [TmplIdxW-1:0] pass_slot_tmpl,
    input logic [LoadW-1:0] pass_slot_load,
    input logic [SlotAddrW-1:0] slot_waddr_pass,
    input slot_t slot_wdata_pass,

    output logic slot_we,
    output logic [SlotAddrW-1:0] slot_waddr,
    output slot_t slot_wdata,
    output logic [2*CfgTemplates-1:0] slot_valid,
    output logic [2*CfgTemplates-1:0] slot_built,
    output logic w2_any,
    output logic [CtxW-1:0] w2_ctx
);
  logic [CfgTemplates-1:0] paired;
  logic [CfgTemplates-1:0] clear_both;
  logic clear_apply;
  logic clear_apply_slot;
  logic [CfgTemplates-1:0] clear_mask;
  logic [CfgTemplates-1:0] clear_both_q;
  logic w1_any;
  logic w1_keep;
  logic w1_count_ok;
  logic w1_bumped;
  logic w1_busy;
  logic w2_keep_next;
  logic [TmplIdxW-1:0] w1_tmpl;
  logic [CtxW-1:0] w1_ctx;
  logic w1_slot;
  logic [SlotAddrW-1:0] w1_addr;
  slot_t w1_data;
  logic w2_keep;
  logic [Groups-1:0] w2_group;
  logic [2*GroupW-1:0] w2_member;

  // Predecoded template index: its group, and its member in the group on the
  // given slot
  function automatic logic [Groups-1:0] group_onehot(input logic [TmplIdxW-1:0] tmpl_index);
    return Groups'(1) << (SplitIdxW'(tmpl_index) >> MemberW);
  endfunction

  function automatic logic [2*GroupW-1:0] member_onehot(input logic [MemberW-1:0] member,
                                                        input logic slot);
    return (2 * GroupW)'(1) << {member, slot};
  endfunction

  // Session compares against every template get a cycle of their own
  always_ff @(posedge clk) begin
    if (rst) begin
      clear_apply <= 1'b0;
    end else begin
      clear_apply <= ev_clear;
    end
  end

  always_ff @(posedge clk) begin
    clear_apply_slot <= ev_clear_slot;
    for (int t = 0; t < CfgTemplates; t++) begin
      clear_mask[t] <= tmpl_sid[t] == ev_clear_sid;
    end
  end

  always_comb begin
    clear_both = busy_q & ~tmpl_busy;
    if (inst_apply) begin
      clear_both = clear_both | inst_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      clear_both_q <= '0;
    end else begin
      clear_both_q <= clear_both;
    end
  end

  // Slot writes take three stages, so that no stage both selects one of 512
  // templates and fans out to all of them: the finish registered with its
  // load count and armed state looked up, then its checks and the predecoded
  // index, then the write and the set. A load in the first stage is caught by
  // its bump, and a disarm in the second by the registered clear that blocks
  // the set.
  always_ff @(posedge clk) begin
    if (rst) begin
      w1_any  <= 1'b0;
      w1_keep <= 1'b0;
      w2_any  <= 1'b0;
      w2_keep <= 1'b0;
    end else begin
      w1_any  <= pass_slot_we;
      w1_keep <= pass_slot_we && !pass_slot_drop && !ctx_killed[pass_slot_ctx];
      w2_any  <= w1_any;
      w2_keep <= w2_keep_next;
    end
  end

  assign w2_keep_next = w1_keep && !ctx_killed[w1_ctx] && w1_count_ok && !w1_bumped && w1_busy
      && !(ev_load && ev_load_tmpl == w1_tmpl) && !(load_apply && ev_load_tmpl_q == w1_tmpl);

  always_ff @(posedge clk) begin
    w1_tmpl <= pass_slot_tmpl;
    w1_ctx <= pass_slot_ctx;
    w1_count_ok <= load_count[pass_slot_tmpl] == pass_slot_load;
    w1_bumped <= load_apply && ev_load_tmpl_q == pass_slot_tmpl;
    w1_busy <= tmpl_busy[pass_slot_tmpl];
    w1_slot <= ctx_slot[pass_slot_ctx];
    w1_addr <= slot_waddr_pass;
    w1_data <= slot_wdata_pass;
    w2_ctx <= w1_ctx;
    w2_group <= group_onehot(w1_tmpl);
    w2_member <= member_onehot(MemberW'(w1_tmpl), w1_slot);
  end

  // The slot RAM registers the write per macro column, which stands for the
  // third stage
  assign slot_we = w2_keep_next;
  assign slot_waddr = w1_addr;
  assign slot_wdata = w1_data;

  // Slot table: a finish sets one bit, loads, disarms, clears and installs
  // clear theirs, and a clear wins over a set in the same cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_built <= '0;
    end else begin
      for (int t = 0; t < CfgTemplates; t++) begin
        logic [1:0] bits;
        bits = slot_built[2*t+:2];
        if (w2_keep && w2_group[t/GroupW] && !clear_both_q[t]) begin
          bits = bits | w2_member[2*(t%GroupW)+:2];
        end
        if (clear_apply && clear_mask[t]) begin
          bits[clear_apply_slot] = 1'b0;
        end
        if (clear_both[t] || (load_apply && load_group[t/GroupW] && load_member[2*(t%GroupW)])) begin
          bits = '0;
        end
        slot_built[2*t+:2] <= bits;
      end
    end
  end

  // A newly armed or loaded template turns fireable on both records at once,
  // because a second fire is prepared on both and the session table checks
  // only the record it issues. Once paired, a slot being rebuilt leaves the
  // other one fireable.
  always_ff @(posedge clk) begin
    if (rst) begin
      paired <= '0;
    end else begin
      for (int t = 0; t < CfgTemplates; t++) begin
        if (clear_both[t] || (load_apply && load_group[t/GroupW] && load_member[2*(t%GroupW)])) begin
          paired[t] <= 1'b0;
        end else if (slot_built[2*t+:2] == 2'b11) begin
          paired[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < CfgTemplates; t++) begin
      slot_valid[2*t]   = slot_built[2*t] && (paired[t] || slot_built[2*t+1]);
      slot_valid[2*t+1] = slot_built[2*t+1] && (paired[t] || slot_built[2*t]);
    end
  end
endmodule
