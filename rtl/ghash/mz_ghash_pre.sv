// Template precompute engine

module mz_ghash_pre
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
    localparam int unsigned PowAddrW = $clog2(CfgSessions * Powers),
    localparam int unsigned HsPowAddrW = SessW + HsChainW,
    localparam int unsigned RecSlots = 2 * CfgSessions,
    localparam int unsigned RecSlotW = SessW + 1,
    localparam int unsigned ListDepth = 8,
    localparam int unsigned ListCountW = $clog2(ListDepth + 1),
    localparam int unsigned OwedW = 5,
    localparam int unsigned WantW = 4,
    localparam int unsigned PickMembers = (RecSlots < 8) ? RecSlots : 8,
    localparam int unsigned PickGroups = RecSlots / PickMembers,
    localparam int unsigned PickMemberW = $clog2(PickMembers),
    localparam int unsigned PickGroupW = (PickGroups > 1) ? $clog2(PickGroups) : 1
) (
    input logic clk,
    input logic rst,

    mz_install_if.dst install,
    mz_aes_key_if.mon key,
    mz_ks_rd_if.reader ks_pre,
    input logic [CfgTemplates-1:0] tmpl_busy,
    mz_gh_tmpl_if.ghash tmpl,

    // Request 0 for powers and chain steps, 1 for finishes and template parts
    output logic [1:0] mul_req,
    input logic [1:0] mul_gnt,
    output gblock_t [1:0] mul_a,
    output gblock_t [1:0] mul_b,
    output logic [1:0][MulCtxW-1:0] mul_ctx,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag,

    output logic slot_we,
    output logic [SlotAddrW-1:0] slot_waddr,
    output slot_t slot_wdata,
    output logic [2*CfgTemplates-1:0] slot_valid,
    output logic tpow_we,
    output logic [TmplIdxW-1:0] tpow_waddr,
    output tpow_t tpow_wdata,

    output logic hs_pow_we,
    output logic [HsPowAddrW-1:0] hs_pow_waddr,
    output gblock_t hs_pow_wdata
);
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [TmplIdxW-1:0] tmpl;
    logic [LoadW-1:0] load;
    blk_desc_t desc;
    logic [BodyBlocks-1:0] blocks;
  } entry_t;

  // Registered events
  logic ev_inst;
  logic [SessW-1:0] ev_inst_sid;
  logic ev_inst_active;
  logic ev_inst_tls;
  logic ev_clear;
  logic [SessW-1:0] ev_clear_sid;
  logic ev_clear_slot;
  rec_t ev_clear_rec;
  logic ev_fill;
  logic [SessW-1:0] ev_fill_sid;
  logic ev_fill_slot;
  logic [$clog2(KsBlocksPerRecord)-1:0] ev_fill_block;
  gblock_t ev_fill_data;
  rec_t ev_fill_rec;
  logic ev_built;
  logic [SessW-1:0] ev_built_sid;
  logic ev_built_slot;
  rec_t ev_built_rec;
  logic ev_load;
  logic [TmplIdxW-1:0] ev_load_tmpl;
  logic [SessW-1:0] ev_load_sid;
  blk_desc_t ev_load_desc;
  logic [TmplLenW-1:0] ev_load_len;
  logic [TmplIdxW-1:0] ev_load_tmpl_q;
  logic [BodyBlocks-1:0] ev_load_blocks;
  blk_desc_t ev_load_desc_q;
  logic [BodyBlocks-1:0] ev_load_blocks_q;
  logic [BodyBlocks-1:0][BlkCountW-1:0] ev_load_below;
  logic [BlkCountW-1:0] ev_load_count;
  logic [TmplLenW-1:0] ev_load_len_q;
  logic desc_we;
  logic [TmplIdxW-1:0] desc_waddr;
  logic [BodyBlocks-1:0] desc_blocks;

  // Session state
  logic [CfgSessions-1:0] sess_active;
  logic [CfgSessions-1:0] sess_tls;
  logic [CfgSessions-1:0] pow_valid;
  logic [CfgSessions-1:0][1:0] ks_ready;
  logic [CfgSessions-1:0][1:0][WantW-1:0] ks_want;
  logic built_current;
  logic [CfgSessions-1:0] sess_ok;

  // Template state
  logic [CfgTemplates-1:0] tmpl_loaded;
  logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid;
  logic [CfgTemplates-1:0][LoadW-1:0] load_count;
  logic [CfgTemplates-1:0] part_valid;
  logic [CfgTemplates-1:0] busy_q;
  logic [CfgTemplates-1:0] arm_pend;
  logic [CfgTemplates-1:0] clear_mask;
  logic [2*CfgTemplates-1:0] slot_built;
  logic [CfgTemplates-1:0] paired;
  logic [CfgTemplates-1:0] clear_both;
  logic clear_apply;
  logic clear_apply_slot;
  logic [CfgTemplates-1:0] inst_mask;
  logic inst_apply;

  // Build requests and contexts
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

  logic [BuildContexts-1:0] ctx_busy;
  logic [BuildContexts-1:0] ctx_killed;
  logic [BuildContexts-1:0] ctx_quiet;
  logic [BuildContexts-1:0][KsBlocksPerRecord-1:0] ctx_have;
  logic [BuildContexts-1:0][SessW-1:0] ctx_sid;
  logic [BuildContexts-1:0] ctx_slot;
  rec_t [BuildContexts-1:0] ctx_rec;
  gblock_t [BuildContexts-1:0][KsBlocksPerRecord-1:0] ctx_stream;
  gblock_t [BuildContexts-1:0][ChainSteps:0] ctx_chain;
  logic [BuildContexts-1:0][ChainSteps:0] ctx_chain_valid;
  gblock_t [BuildContexts-1:0] ctx_h2;
  logic [BuildContexts-1:0] ctx_kill;
  logic [BuildContexts-1:0] ctx_release;
  logic [BuildContexts-1:0] scan_pend;
  logic [BuildContexts-1:0][OwedW-1:0] owed;
  logic free_any;
  logic [CtxW-1:0] free_ctx;
  logic start_valid;
  logic start_capture;
  logic [SessW-1:0] start_sid;
  logic start_slot;
  logic start_read_q;
  logic [CtxW-1:0] start_ctx_q;
  rec_t rec_rdata;
  logic [SessW-1:0] ks_pre_sid;
  logic [$clog2(KsBlocksPerRecord)-1:0] ks_pre_block;

  // Template list
  logic scan_out;
  logic [CtxW-1:0] scan_ctx;
  logic [TmplIdxW-1:0] scan_tmpl;
  logic scan_done;
  logic [CtxW-1:0] scan_done_ctx;
  logic scan_room;
  logic list_push;
  entry_t list_wdata;
  logic list_pop;
  entry_t list_head;
  logic list_empty;
  logic list_pop_ready;
  logic unused_list_full;
  logic [ListCountW-1:0] list_count;
  logic desc_q;
  logic [CtxW-1:0] desc_ctx_q;
  logic [TmplIdxW-1:0] desc_tmpl_q;
  logic [$bits(blk_desc_t)+BodyBlocks-1:0] desc_rdata;

  // Pass, parts and slots
  logic pass_row_req;
  logic pass_row_gnt;
  logic [TmplIdxW-1:0] pass_row_tmpl;
  logic [1:0] pass_row_index;
  logic part_row_req;
  logic part_row_gnt;
  logic [TmplIdxW-1:0] part_row_tmpl;
  logic [1:0] part_row_index;
  logic t0_re;
  logic [TmplIdxW-1:0] t0_raddr;
  gblock_t t0_rdata;
  logic pass_slot_we;
  logic [TmplIdxW-1:0] pass_slot_tmpl;
  logic [CtxW-1:0] pass_slot_ctx;
  logic [LoadW-1:0] pass_slot_load;
  logic pass_slot_drop;
  logic [SlotAddrW-1:0] slot_waddr_pass;
  slot_t slot_wdata_pass;
  logic w1_any;
  logic w1_keep;
  logic w1_count_ok;
  logic w1_bumped;
  logic w1_busy;
  logic w2_keep_next;
  logic [CfgTemplates-1:0] clear_both_q;
  logic [TmplIdxW-1:0] w1_tmpl;
  logic [CtxW-1:0] w1_ctx;
  logic w1_slot;
  logic [SlotAddrW-1:0] w1_addr;
  slot_t w1_data;
  logic w2_any;
  logic w2_keep;
  logic [CtxW-1:0] w2_ctx;
  logic [Groups-1:0] w2_group;
  logic [2*GroupW-1:0] w2_member;
  logic load_apply;
  logic [Groups-1:0] load_group;
  logic [2*GroupW-1:0] load_member;

  logic fin_req;
  logic fin_gnt;
  gblock_t fin_a;
  gblock_t fin_b;
  logic part_req;
  logic part_gnt;
  gblock_t part_a;
  gblock_t part_b;
  logic chain_req;
  logic chain_gnt;
  gblock_t chain_a;
  gblock_t chain_b;
  logic [MulCtxW-1:0] chain_ctx;

  logic part_we;
  logic [TmplIdxW-1:0] part_tmpl;
  logic [LoadW-1:0] part_load;
  logic part_dead;
  gblock_t part_value;
  tpow_t part_tpow;
  logic [SessW-1:0] part_sid;
  logic p1_we;
  logic [TmplIdxW-1:0] p1_tmpl;
  logic [SessW-1:0] p1_sid;
  logic [LoadW-1:0] p1_load;
  logic p1_dead;
  gblock_t p1_value;
  tpow_t p1_tpow;
  logic p2_any;
  logic p2_keep;
  logic p2_keep_next;
  logic [TmplIdxW-1:0] p2_tmpl;
  logic [SessW-1:0] p2_sid;
  gblock_t p2_value;
  logic [Groups-1:0] p2_group;
  logic [2*GroupW-1:0] p2_member;

  logic pow_req;
  logic pow_gnt;
  gblock_t pow_a;
  gblock_t pow_b;
  logic [MulCtxW-1:0] pow_ctx;
  logic pow_re;
  logic [PowAddrW-1:0] pow_raddr;
  gblock_t pow_rdata;
  logic hkey_we;
  logic [SessW-1:0] hkey_waddr;
  gblock_t [1:0] hkey_wdata;

  // Register the events
  always_ff @(posedge clk) begin
    if (rst) begin
      ev_inst  <= 1'b0;
      ev_clear <= 1'b0;
      ev_built <= 1'b0;
      ev_load  <= 1'b0;
      ev_fill  <= 1'b0;
    end else begin
      ev_fill  <= ks_pre.fill;
      ev_inst  <= install.valid;
      ev_clear <= ks_pre.clear;
      ev_built <= ks_pre.built;
      ev_load  <= tmpl.load_valid;
    end
  end

  // Only the mode is taken from the install words
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_install_w0_t install_w0;
  /* verilator lint_on UNUSEDSIGNAL */
  assign install_w0 = cmd_install_w0_t'(install.words[0]);

  always_ff @(posedge clk) begin
    ev_inst_sid <= SessW'(install.sid);
    ev_inst_active <= install.active;
    ev_inst_tls <= install_w0.mode != MODE_TCP;
    ev_clear_sid <= SessW'(ks_pre.clear_sid);
    ev_clear_slot <= ks_pre.clear_slot;
    ev_clear_rec <= ks_pre.clear_rec;
    ev_fill_sid <= SessW'(ks_pre.fill_sid);
    ev_fill_slot <= ks_pre.fill_slot;
    ev_fill_block <= $clog2(KsBlocksPerRecord)'(ks_pre.fill_block);
    ev_fill_data <= ks_pre.fill_data;
    ev_fill_rec <= ks_pre.fill_rec;
    ev_built_sid <= SessW'(ks_pre.built_sid);
    ev_built_slot <= ks_pre.built_slot;
    ev_built_rec <= ks_pre.built_rec;
    ev_load_tmpl <= TmplIdxW'(tmpl.load_tmpl);
    ev_load_sid <= SessW'(tmpl.load_sid);
    ev_load_blocks <= tmpl.load_blocks;
    ev_load_len <= tmpl.load_len;
    ev_load_tmpl_q <= ev_load_tmpl;
  end

  // Compact the patched-block list over two stages, then write it to the
  // descriptor RAMs. A block is entry k when k patched blocks lie below it.
  // The two halves of the body are counted side by side.
  always_ff @(posedge clk) begin
    logic [BlkCountW-1:0] low;
    logic [BlkCountW-1:0] high;
    low  = '0;
    high = '0;
    for (int b = 0; b < BodyBlocks / 2; b++) begin
      ev_load_below[b] <= low;
      if (blocks_counted(low) && ev_load_blocks[b]) begin
        low = low + 1'b1;
      end
    end
    for (int b = BodyBlocks / 2; b < BodyBlocks; b++) begin
      ev_load_below[b] <= counted_sum(low, high);
      if (blocks_counted(high) && ev_load_blocks[b]) begin
        high = high + 1'b1;
      end
    end
    ev_load_count <= counted_sum(low, high);
    ev_load_blocks_q <= ev_load_blocks;
    ev_load_len_q <= ev_load_len;
  end

  always_comb begin
    ev_load_desc.len   = ev_load_len_q;
    ev_load_desc.count = ev_load_count;
    ev_load_desc.index = '0;
    for (int b = 0; b < BodyBlocks; b++) begin
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        if (ev_load_blocks_q[b] && ev_load_below[b] == BlkCountW'(k)) begin
          ev_load_desc.index[k] = ev_load_desc.index[k] | BlkIdxW'(b);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_we <= 1'b0;
    end else begin
      desc_we <= load_apply;
    end
  end

  always_ff @(posedge clk) begin
    ev_load_desc_q <= ev_load_desc;
    desc_blocks <= ev_load_blocks_q;
    desc_waddr <= ev_load_tmpl_q;
  end

  // Predecoded template index: its group, and its member in the group on the
  // given slot
  function automatic logic [Groups-1:0] group_onehot(input logic [TmplIdxW-1:0] tmpl_index);
    return Groups'(1) << (tmpl_index / TmplIdxW'(GroupW));
  endfunction

  function automatic logic [2*GroupW-1:0] member_onehot(input logic [TmplIdxW-1:0] tmpl_index,
                                                        input logic slot);
    return (2 * GroupW)'(1) << {tmpl_index % TmplIdxW'(GroupW), slot};
  endfunction

  // The block list keeps the first MaxPatchedBlocks patched blocks
  function automatic logic blocks_counted(input logic [BlkCountW-1:0] below);
    return below < BlkCountW'(MaxPatchedBlocks);
  endfunction

  function automatic logic [BlkCountW-1:0] counted_sum(input logic [BlkCountW-1:0] low,
                                                       input logic [BlkCountW-1:0] high);
    logic [BlkCountW:0] total;
    total = {1'b0, low} + {1'b0, high};
    return (total > (BlkCountW + 1)'(MaxPatchedBlocks)) ? BlkCountW'(MaxPatchedBlocks)
        : BlkCountW'(total);
  endfunction

  // A slot is ready for reads only when its newest rebuild is written. The
  // records of one slot in flight differ by multiples of 2, so a few bits of
  // the record tell them apart.
  assign built_current = ev_built && ev_built_rec[WantW:1] == ks_want[ev_built_sid][ev_built_slot];

  // Session state
  assign sess_ok = sess_active & sess_tls & pow_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      sess_active <= '0;
      sess_tls <= '0;
      ks_ready <= '0;
      ks_want <= '0;
    end else begin
      if (built_current) begin
        ks_ready[ev_built_sid][ev_built_slot] <= 1'b1;
      end
      if (ev_clear) begin
        ks_ready[ev_clear_sid][ev_clear_slot] <= 1'b0;
        ks_want[ev_clear_sid][ev_clear_slot]  <= ev_clear_rec[WantW:1];
      end
      if (ev_inst) begin
        sess_active[ev_inst_sid] <= ev_inst_active;
        sess_tls[ev_inst_sid] <= ev_inst_active && ev_inst_tls;
        if (!ev_inst_active) begin
          ks_ready[ev_inst_sid] <= '0;
        end
      end
    end
  end

  // Session keys and their powers
  mz_ghash_pow u_pow (
      .clk(clk),
      .rst(rst),
      .key(key),
      .inst(ev_inst),
      .inst_sid(ev_inst_sid),
      .pow_valid(pow_valid),
      .mul_req(pow_req),
      .mul_gnt(pow_gnt),
      .mul_a(pow_a),
      .mul_b(pow_b),
      .mul_ctx(pow_ctx),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag),
      .pow_re(pow_re),
      .pow_raddr(pow_raddr),
      .pow_rdata(pow_rdata),
      .hkey_we(hkey_we),
      .hkey_waddr(hkey_waddr),
      .hkey_wdata(hkey_wdata),
      .hs_pow_we(hs_pow_we),
      .hs_pow_waddr(hs_pow_waddr),
      .hs_pow_wdata(hs_pow_wdata)
  );

  // Template state
  always_ff @(posedge clk) begin
    if (rst) begin
      tmpl_loaded <= '0;
      tmpl_sid <= '0;
      load_count <= '0;
      part_valid <= '0;
      busy_q <= '0;
    end else begin
      busy_q <= tmpl_busy;
      for (int t = 0; t < CfgTemplates; t++) begin
        if (p2_keep && p2_group[t/GroupW] && p2_member[2*(t%GroupW)]) begin
          part_valid[t] <= 1'b1;
        end
      end
      if (ev_load) begin
        tmpl_loaded[ev_load_tmpl] <= 1'b1;
        tmpl_sid[ev_load_tmpl] <= ev_load_sid;
      end
      for (int t = 0; t < CfgTemplates; t++) begin
        if (load_apply && load_group[t/GroupW] && load_member[2*(t%GroupW)]) begin
          part_valid[t] <= 1'b0;
          load_count[t] <= load_count[t] + 1'b1;
        end
      end
      if (inst_apply) begin
        part_valid <= part_valid & ~inst_mask;
      end
    end
  end

  // Session compares against every template get a cycle of their own
  always_ff @(posedge clk) begin
    if (rst) begin
      clear_apply <= 1'b0;
      inst_apply  <= 1'b0;
    end else begin
      clear_apply <= ev_clear;
      inst_apply  <= ev_inst;
    end
  end

  always_ff @(posedge clk) begin
    clear_apply_slot <= ev_clear_slot;
    for (int t = 0; t < CfgTemplates; t++) begin
      clear_mask[t] <= tmpl_sid[t] == ev_clear_sid;
      inst_mask[t]  <= tmpl_sid[t] == ev_inst_sid;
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
    w2_member <= member_onehot(w1_tmpl, w1_slot);
  end

  // The slot RAM registers the write per macro column, which stands for the
  // third stage
  assign slot_we = w2_keep_next;
  assign slot_waddr = w1_addr;
  assign slot_wdata = w1_data;

  // Predecoded template and session events
  always_ff @(posedge clk) begin
    if (rst) begin
      load_apply <= 1'b0;
    end else begin
      load_apply <= ev_load;
    end
  end

  always_ff @(posedge clk) begin
    load_group  <= group_onehot(ev_load_tmpl);
    load_member <= member_onehot(ev_load_tmpl, 1'b0);
  end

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
    arm_tmpl_q <= TmplIdxW'(arm_group) * TmplIdxW'(GroupW) + TmplIdxW'(arm_member);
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
    build_pick = RecSlotW'(pick_group) * RecSlotW'(PickMembers)
        + RecSlotW'(pick_group_low[pick_group]);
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

  // Clears and installs void the builds of their record or session. A
  // context is freed once its scan has ended and every listed template is
  // written, even when its chain is not complete, so that builds of short
  // templates hold it only as long as their own chain steps.
  always_comb begin
    for (int c = 0; c < BuildContexts; c++) begin
      ctx_kill[c] = (ev_clear && ctx_sid[c] == ev_clear_sid && ctx_slot[c] == ev_clear_slot)
          || (ev_inst && ctx_sid[c] == ev_inst_sid);
      ctx_release[c] = ctx_busy[c] && ctx_quiet[c] && !scan_pend[c] && owed[c] == '0
          && !(scan_out && scan_ctx == CtxW'(c)) && !(desc_q && desc_ctx_q == CtxW'(c))
          && !(start_valid && free_ctx == CtxW'(c));
    end
  end

  mz_ghash_chain u_chain (
      .clk(clk),
      .rst(rst),
      .start_valid(start_valid),
      .start_ctx(free_ctx),
      .start_sid(start_sid),
      .start_slot(start_slot),
      .start_capture(start_capture),
      .start_rec(ev_clear_rec),
      .rec_valid(start_read_q),
      .rec_ctx(start_ctx_q),
      .rec_value(rec_rdata),
      .kill(ctx_kill),
      .pow_valid(pow_valid),
      .hkey_we(hkey_we),
      .hkey_waddr(hkey_waddr),
      .hkey_wdata(hkey_wdata),
      .ks_req(ks_pre.req),
      .ks_gnt(ks_pre.gnt),
      .ks_sid(ks_pre_sid),
      .ks_slot(ks_pre.slot),
      .ks_block(ks_pre_block),
      .ks_rsp(ks_pre.rsp),
      .ks_data(ks_pre.data),
      .fill(ev_fill),
      .fill_sid(ev_fill_sid),
      .fill_slot(ev_fill_slot),
      .fill_block(ev_fill_block),
      .fill_data(ev_fill_data),
      .fill_rec(ev_fill_rec),
      .mul_req(chain_req),
      .mul_gnt(chain_gnt),
      .mul_a(chain_a),
      .mul_b(chain_b),
      .mul_ctx(chain_ctx),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag),
      .busy(ctx_busy),
      .killed(ctx_killed),
      .quiet(ctx_quiet),
      .have(ctx_have),
      .ctx_sid(ctx_sid),
      .ctx_slot(ctx_slot),
      .ctx_rec(ctx_rec),
      .stream(ctx_stream),
      .chain(ctx_chain),
      .chain_valid(ctx_chain_valid),
      .h2(ctx_h2),
      .release_ctx(ctx_release)
  );

  assign ks_pre.sid   = sid_t'(ks_pre_sid);
  assign ks_pre.block = mz_aes_pkg::KsBlockW'(ks_pre_block);

  // Scan the session's templates for each started context
  always_ff @(posedge clk) begin
    if (rst) begin
      scan_pend <= '0;
    end else begin
      for (int c = 0; c < BuildContexts; c++) begin
        if (start_valid && free_ctx == CtxW'(c)) begin
          scan_pend[c] <= 1'b1;
        end else if (scan_done && scan_done_ctx == CtxW'(c)) begin
          scan_pend[c] <= 1'b0;
        end
      end
    end
  end

  assign scan_room = (ListCountW + 1)'(list_count) + (ListCountW + 1)'(desc_q)
      < (ListCountW + 1)'(ListDepth);

  mz_ghash_scan u_scan (
      .clk(clk),
      .rst(rst),
      .start_valid(start_valid),
      .start_ctx(free_ctx),
      .start_sid(start_sid),
      .start_slot(start_slot),
      .start_all(start_capture),
      .killed(ctx_killed),
      .tmpl_busy(tmpl_busy),
      .tmpl_loaded(tmpl_loaded),
      .tmpl_sid(tmpl_sid),
      .part_valid(part_valid),
      .slot_valid(slot_built),
      .room(scan_room),
      .out_valid(scan_out),
      .out_ctx(scan_ctx),
      .out_tmpl(scan_tmpl),
      .done_valid(scan_done),
      .done_ctx(scan_done_ctx)
  );

  // Entries owed a slot write, per context
  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= '0;
    end else begin
      for (int c = 0; c < BuildContexts; c++) begin
        owed[c] <= owed[c] + OwedW'(desc_q && desc_ctx_q == CtxW'(c))
            - OwedW'(w2_any && w2_ctx == CtxW'(c));
      end
    end
  end

  // Descriptor of each listed template, then into the list
  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width($bits(blk_desc_t) + BodyBlocks)
  ) u_desc (
      .clk(clk),
      .we(desc_we),
      .waddr(desc_waddr),
      .wdata({ev_load_desc_q, desc_blocks}),
      .re(scan_out),
      .raddr(scan_tmpl),
      .rdata(desc_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_q <= 1'b0;
    end else begin
      desc_q <= scan_out;
    end
  end

  always_ff @(posedge clk) begin
    desc_ctx_q  <= scan_ctx;
    desc_tmpl_q <= scan_tmpl;
  end

  assign list_push = desc_q;
  assign list_wdata = '{
          ctx: desc_ctx_q,
          tmpl: desc_tmpl_q,
          load: load_count[desc_tmpl_q],
          desc: desc_rdata[$bits(desc_rdata)-1:BodyBlocks],
          blocks: desc_rdata[BodyBlocks-1:0]
      };

  mz_fifo #(
      .Width($bits(entry_t)),
      .Depth(ListDepth)
  ) u_list (
      .clk  (clk),
      .rst  (rst),
      .push (list_push),
      .wdata(list_wdata),
      .pop  (list_pop),
      .rdata(list_head),
      .empty(list_empty),
      .full (unused_list_full),
      .count(list_count)
  );

  mz_ghash_pass u_pass (
      .clk(clk),
      .rst(rst),
      .killed(ctx_killed),
      .stream_have(ctx_have),
      .ctx_slot(ctx_slot),
      .ctx_rec(ctx_rec),
      .stream(ctx_stream),
      .chain(ctx_chain),
      .chain_valid(ctx_chain_valid),
      .h2(ctx_h2),
      .tmpl_valid(!list_empty),
      .tmpl_ready(list_pop_ready),
      .tmpl_ctx(list_head.ctx),
      .tmpl_index(list_head.tmpl),
      .tmpl_load(list_head.load),
      .tmpl_desc(list_head.desc),
      .tmpl_blocks(list_head.blocks),
      .row_req(pass_row_req),
      .row_gnt(pass_row_gnt),
      .row_tmpl(pass_row_tmpl),
      .row_index(pass_row_index),
      .row_data(tmpl.row_data),
      .mul_req(fin_req),
      .mul_gnt(fin_gnt),
      .mul_a(fin_a),
      .mul_b(fin_b),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag),
      .t0_re(t0_re),
      .t0_raddr(t0_raddr),
      .t0_rdata(t0_rdata),
      .slot_we(pass_slot_we),
      .slot_waddr(slot_waddr_pass),
      .slot_wdata(slot_wdata_pass),
      .slot_tmpl(pass_slot_tmpl),
      .slot_ctx(pass_slot_ctx),
      .slot_load(pass_slot_load),
      .slot_drop(pass_slot_drop)
  );

  assign list_pop = !list_empty && list_pop_ready;

  // Template parts and the powers of their patched blocks
  mz_ghash_part u_part (
      .clk(clk),
      .rst(rst),
      .tmpl_busy(tmpl_busy),
      .tmpl_loaded(tmpl_loaded),
      .tmpl_sid(tmpl_sid),
      .load_count(load_count),
      .part_valid(part_valid),
      .sess_ok(sess_ok),
      .inst(ev_inst),
      .inst_sid(ev_inst_sid),
      .desc_we(desc_we),
      .desc_waddr(desc_waddr),
      .desc_wdata({ev_load_desc_q, desc_blocks}),
      .pow_re(pow_re),
      .pow_raddr(pow_raddr),
      .pow_rdata(pow_rdata),
      .row_req(part_row_req),
      .row_gnt(part_row_gnt),
      .row_tmpl(part_row_tmpl),
      .row_index(part_row_index),
      .row_data(tmpl.row_data),
      .mul_req(part_req),
      .mul_gnt(part_gnt),
      .mul_a(part_a),
      .mul_b(part_b),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag),
      .part_we(part_we),
      .part_tmpl(part_tmpl),
      .part_sid(part_sid),
      .part_load(part_load),
      .part_dead(part_dead),
      .part_value(part_value),
      .part_tpow(part_tpow),
      .done_valid(p2_any),
      .done_group(p2_group),
      .done_member(p2_member)
  );

  // Part writes take three stages like the slot writes
  always_ff @(posedge clk) begin
    if (rst) begin
      p1_we   <= 1'b0;
      p2_keep <= 1'b0;
      p2_any  <= 1'b0;
    end else begin
      p1_we   <= part_we;
      p2_any  <= p1_we;
      p2_keep <= p2_keep_next;
    end
  end

  assign p2_keep_next = p1_we && !p1_dead && load_count[p1_tmpl] == p1_load
      && !(ev_load && ev_load_tmpl == p1_tmpl) && !(load_apply && ev_load_tmpl_q == p1_tmpl)
      && !(ev_inst && ev_inst_sid == p1_sid);

  always_ff @(posedge clk) begin
    p1_tmpl <= part_tmpl;
    p1_sid <= part_sid;
    p1_load <= part_load;
    p1_dead <= part_dead || (ev_inst && ev_inst_sid == part_sid);
    p1_value <= part_value;
    p1_tpow <= part_tpow;
    p2_tmpl <= p1_tmpl;
    p2_sid <= p1_sid;
    p2_value <= p1_value;
    p2_group <= group_onehot(p1_tmpl);
    p2_member <= member_onehot(p1_tmpl, 1'b0);
  end

  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width(128)
  ) u_part_ram (
      .clk(clk),
      .we(p2_keep),
      .waddr(p2_tmpl),
      .wdata(p2_value),
      .re(t0_re),
      .raddr(t0_raddr),
      .rdata(t0_rdata)
  );

  // The power RAM registers the write per macro column, as the slot RAM does
  assign tpow_we = p2_keep_next;
  assign tpow_waddr = p1_tmpl;
  assign tpow_wdata = p1_tpow;

  // Template rows: the part engine first
  assign tmpl.row_req = part_row_req || pass_row_req;
  assign tmpl.row_tmpl = part_row_req ? tmpl_t'(part_row_tmpl) : tmpl_t'(pass_row_tmpl);
  assign tmpl.row_index = part_row_req ? part_row_index : pass_row_index;
  assign part_row_gnt = part_row_req && tmpl.row_gnt;
  assign pass_row_gnt = !part_row_req && tmpl.row_gnt;

  // Multiplier requests: powers before chains, finishes before parts
  assign mul_req[0] = pow_req || chain_req;
  assign mul_a[0] = pow_req ? pow_a : chain_a;
  assign mul_b[0] = pow_req ? pow_b : chain_b;
  assign mul_ctx[0] = pow_req ? pow_ctx : chain_ctx;
  assign pow_gnt = pow_req && mul_gnt[0];
  assign chain_gnt = !pow_req && mul_gnt[0];

  assign mul_req[1] = fin_req || part_req;
  assign mul_a[1] = fin_req ? fin_a : part_a;
  assign mul_b[1] = fin_req ? fin_b : part_b;
  assign mul_ctx[1] = fin_req ? '1 : MulCtxW'(BuildContexts + 1);
  assign fin_gnt = fin_req && mul_gnt[1];
  assign part_gnt = !fin_req && mul_gnt[1];
endmodule
