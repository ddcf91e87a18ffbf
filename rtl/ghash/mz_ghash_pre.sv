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
    // A template index split into group and member, one bit wider than the
    // index when a single group holds every template
    localparam int unsigned SplitIdxW = GroupIdxW + MemberW,
    localparam int unsigned PowAddrW = $clog2(CfgSessions * Powers),
    localparam int unsigned HsPowAddrW = SessW + HsChainW,
    localparam int unsigned ListDepth = 8,
    localparam int unsigned ListCountW = $clog2(ListDepth + 1),
    localparam int unsigned OwedW = 5,
    localparam int unsigned WantW = 4,
    localparam int unsigned BlockW = $clog2(KsBlocksPerRecord)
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
  logic [BlockW-1:0] ev_fill_block;
  gblock_t ev_fill_data;
  rec_t ev_fill_rec;
  logic ev_built;
  logic [SessW-1:0] ev_built_sid;
  logic ev_built_slot;
  rec_t ev_built_rec;
  logic ev_load;
  logic [TmplIdxW-1:0] ev_load_tmpl;
  logic [SessW-1:0] ev_load_sid;
  logic [TmplLenW-1:0] ev_load_len;
  logic [TmplIdxW-1:0] ev_load_tmpl_q;
  logic [BodyBlocks-1:0] ev_load_blocks;
  blk_desc_t ev_load_desc_q;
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
  logic [CfgSessions-1:0][BlockW-1:0] span;
  logic [CfgSessions-1:0][1:0][BlockW-1:0] ks_cover;
  logic [CfgSessions-1:0][1:0] ks_open;
  logic [CfgSessions-1:0][BlockW-1:0] span_next;
  logic [CfgSessions-1:0][1:0] ready_next;
  logic [CfgSessions-1:0][1:0][BlockW-1:0] cover_next;
  logic [CfgSessions-1:0][1:0] open_next;
  logic [BlockW-1:0] ev_load_last;
  logic grow;
  logic [SessW-1:0] grow_sid;
  logic [CfgSessions-1:0] sess_ok;

  // Template state
  logic [CfgTemplates-1:0] tmpl_loaded;
  logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid;
  logic [CfgTemplates-1:0][LoadW-1:0] load_count;
  logic [CfgTemplates-1:0] part_valid;
  logic [2*CfgTemplates-1:0] slot_built;
  logic [CfgTemplates-1:0] busy_q;
  logic [CfgTemplates-1:0] inst_mask;
  logic inst_apply;

  // Build requests and contexts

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
  logic [CtxW-1:0] free_ctx;
  logic start_valid;
  logic start_capture;
  logic [SessW-1:0] start_sid;
  logic start_slot;
  logic start_read_q;
  logic [CtxW-1:0] start_ctx_q;
  rec_t rec_rdata;
  logic [SessW-1:0] ks_pre_sid;
  logic [BlockW-1:0] ks_pre_block;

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
  logic w2_any;
  logic [CtxW-1:0] w2_ctx;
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
    ev_fill_block <= BlockW'(ks_pre.fill_block);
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

  // Patched-block list of a loaded template
  mz_ghash_blist u_blist (
      .clk(clk),
      .rst(rst),
      .load_blocks(ev_load_blocks),
      .load_len(ev_load_len),
      .load_tmpl(ev_load_tmpl_q),
      .load_apply(load_apply),
      .desc_we(desc_we),
      .desc_waddr(desc_waddr),
      .desc_load(ev_load_desc_q),
      .desc_blocks(desc_blocks)
  );

  // Predecoded template index: its group, and its member in the group on the
  // given slot
  function automatic logic [Groups-1:0] group_onehot(input logic [TmplIdxW-1:0] tmpl_index);
    return Groups'(1) << (SplitIdxW'(tmpl_index) >> MemberW);
  endfunction

  function automatic logic [2*GroupW-1:0] member_onehot(input logic [MemberW-1:0] member,
                                                        input logic slot);
    return (2 * GroupW)'(1) << {member, slot};
  endfunction

  // A slot is ready for reads only when its newest rebuild is written. The
  // records of one slot in flight differ by multiples of 2, so a few bits of
  // the record tell them apart.
  assign built_current = ev_built && ev_built_rec[WantW:1] == ks_want[ev_built_sid][ev_built_slot];

  // Last keystream block of each session's rebuilds, as the keystream buffer
  // keeps it: J0, then the body and content type of its longest template
  assign ev_load_last  = BlockW'((32'(ev_load_len) + 32'd16) >> 4);

  always_ff @(posedge clk) begin
    if (rst) begin
      grow <= 1'b0;
    end else begin
      grow <= ev_load && ev_load_last > span[ev_load_sid];
    end
  end

  always_ff @(posedge clk) begin
    grow_sid <= ev_load_sid;
  end

  // A slot is read only once its newest rebuild covers the session's span.
  // The built report comes with the fill of the last block written, which
  // is the last block covered. The readiness is registered from the next
  // values of the slot and span state, so the build pick reads a flag.
  always_comb begin
    span_next = span;
    if (ev_load && ev_load_last > span[ev_load_sid]) begin
      span_next[ev_load_sid] = ev_load_last;
    end
    ready_next = ks_ready;
    cover_next = ks_cover;
    if (built_current) begin
      ready_next[ev_built_sid][ev_built_slot] = 1'b1;
      cover_next[ev_built_sid][ev_built_slot] = ev_fill_block;
    end
    if (ev_clear) begin
      ready_next[ev_clear_sid][ev_clear_slot] = 1'b0;
    end
    if (ev_inst && !ev_inst_active) begin
      ready_next[ev_inst_sid] = '0;
    end
    for (int s = 0; s < CfgSessions; s++) begin
      for (int k = 0; k < 2; k++) begin
        open_next[s][k] = ready_next[s][k] && cover_next[s][k] >= span_next[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    ks_cover <= cover_next;
  end

  // Session state
  assign sess_ok = sess_active & sess_tls & pow_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < CfgSessions; s++) begin
        span[s] <= BlockW'(1);
      end
      sess_active <= '0;
      sess_tls <= '0;
      ks_ready <= '0;
      ks_open <= '0;
      ks_want <= '0;
    end else begin
      span <= span_next;
      ks_ready <= ready_next;
      ks_open <= open_next;
      if (ev_clear) begin
        ks_want[ev_clear_sid][ev_clear_slot] <= ev_clear_rec[WantW:1];
      end
      if (ev_inst) begin
        sess_active[ev_inst_sid] <= ev_inst_active;
        sess_tls[ev_inst_sid] <= ev_inst_active && ev_inst_tls;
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
      inst_apply <= 1'b0;
    end else begin
      inst_apply <= ev_inst;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < CfgTemplates; t++) begin
      inst_mask[t] <= tmpl_sid[t] == ev_inst_sid;
    end
  end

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
    load_member <= member_onehot(MemberW'(ev_load_tmpl), 1'b0);
  end

  // Slot table of the armed templates
  mz_ghash_slots u_slots (
      .clk(clk),
      .rst(rst),
      .tmpl_busy(tmpl_busy),
      .busy_q(busy_q),
      .tmpl_sid(tmpl_sid),
      .load_count(load_count),
      .ev_clear(ev_clear),
      .ev_clear_sid(ev_clear_sid),
      .ev_clear_slot(ev_clear_slot),
      .inst_apply(inst_apply),
      .inst_mask(inst_mask),
      .ev_load(ev_load),
      .ev_load_tmpl(ev_load_tmpl),
      .ev_load_tmpl_q(ev_load_tmpl_q),
      .load_apply(load_apply),
      .load_group(load_group),
      .load_member(load_member),
      .ctx_killed(ctx_killed),
      .ctx_slot(ctx_slot),
      .pass_slot_we(pass_slot_we),
      .pass_slot_drop(pass_slot_drop),
      .pass_slot_ctx(pass_slot_ctx),
      .pass_slot_tmpl(pass_slot_tmpl),
      .pass_slot_load(pass_slot_load),
      .slot_waddr_pass(slot_waddr_pass),
      .slot_wdata_pass(slot_wdata_pass),
      .slot_we(slot_we),
      .slot_waddr(slot_waddr),
      .slot_wdata(slot_wdata),
      .slot_valid(slot_valid),
      .slot_built(slot_built),
      .w2_any(w2_any),
      .w2_ctx(w2_ctx)
  );

  // Build requests and starts
  mz_ghash_start u_start (
      .clk(clk),
      .rst(rst),
      .tmpl_busy(tmpl_busy),
      .busy_q(busy_q),
      .tmpl_loaded(tmpl_loaded),
      .part_valid(part_valid),
      .tmpl_sid(tmpl_sid),
      .p2_keep(p2_keep),
      .p2_sid(p2_sid),
      .ev_inst(ev_inst),
      .ev_inst_sid(ev_inst_sid),
      .ev_inst_active(ev_inst_active),
      .ev_clear(ev_clear),
      .ev_clear_sid(ev_clear_sid),
      .ev_clear_slot(ev_clear_slot),
      .built_current(built_current),
      .ev_built_sid(ev_built_sid),
      .ev_built_slot(ev_built_slot),
      .ev_built_rec(ev_built_rec),
      .grow(grow),
      .grow_sid(grow_sid),
      .ks_ready(ks_open),
      .sess_ok(sess_ok),
      .ctx_busy(ctx_busy),
      .ctx_quiet(ctx_quiet),
      .ctx_sid(ctx_sid),
      .ctx_slot(ctx_slot),
      .scan_pend(scan_pend),
      .owed(owed),
      .scan_out(scan_out),
      .scan_ctx(scan_ctx),
      .desc_q(desc_q),
      .desc_ctx_q(desc_ctx_q),
      .start_valid(start_valid),
      .start_capture(start_capture),
      .start_sid(start_sid),
      .start_slot(start_slot),
      .free_ctx(free_ctx),
      .start_read_q(start_read_q),
      .start_ctx_q(start_ctx_q),
      .rec_rdata(rec_rdata),
      .ctx_kill(ctx_kill),
      .ctx_release(ctx_release)
  );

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
    p2_member <= member_onehot(MemberW'(p1_tmpl), 1'b0);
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
