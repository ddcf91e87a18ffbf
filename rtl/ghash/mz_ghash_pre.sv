// Template precompute engine

// Jobs run one at a time. A powers job makes H^2 to H^18 of a new session
// key. A record job reads one keystream slot of a session, runs the Horner
// chain Y_j = (Y_(j-1) + KS_j) * H over it, and passes every armed template
// of the session (or one newly armed template) through mz_ghash_pass. A
// template whose template part is not known gets it first: the GHASH of its
// AAD, its body with patched blocks as zeros, and its length block.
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
    localparam int unsigned HsPowAddrW = SessW + HsChainW
) (
    input logic clk,
    input logic rst,

    mz_install_if.dst install,
    mz_aes_key_if.mon key,
    mz_ks_rd_if.reader ks_pre,
    input logic [CfgTemplates-1:0] tmpl_busy,
    mz_gh_tmpl_if.ghash tmpl,

    // Lane requests: 0 for the powers, chain and template part, 1 for finishes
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
  localparam logic [MulCtxW-1:0] CtxPowers = MulCtxW'(1);
  localparam logic [MulCtxW-1:0] CtxChain = MulCtxW'(2);
  localparam logic [MulCtxW-1:0] CtxPart = MulCtxW'(3);
  localparam logic [MulCtxW-1:0] CtxFinish = '1;

  typedef enum logic [4:0] {
    J_IDLE,
    J_POW_LOAD,
    J_POW_MUL,
    J_POW_WAIT,
    J_REC_START,
    J_REC_KEY,
    J_REC_STREAM,
    J_SCAN,
    J_DESC,
    J_FEED,
    J_PART_WAIT,
    J_PART_ROWS,
    J_PART_DATA,
    J_PART_MUL,
    J_PART_PROD,
    J_PART_POW,
    J_PART_WRITE,
    J_DRAIN
  } job_state_e;

  // Registered events
  logic ev_inst;
  logic [SessW-1:0] ev_inst_sid;
  logic ev_inst_active;
  logic ev_inst_tls;
  logic ev_clear;
  logic [SessW-1:0] ev_clear_sid;
  logic ev_clear_slot;
  logic ev_built;
  logic [SessW-1:0] ev_built_sid;
  logic ev_built_slot;
  rec_t ev_built_rec;
  logic ev_load;
  logic [TmplIdxW-1:0] ev_load_tmpl;
  logic [SessW-1:0] ev_load_sid;
  blk_desc_t ev_load_desc;
  logic [BodyBlocks-1:0] ev_load_blocks;

  // Session state
  logic [CfgSessions-1:0] sess_active;
  logic [CfgSessions-1:0] sess_tls;
  logic [CfgSessions-1:0] pow_valid;
  logic [CfgSessions-1:0][1:0] key_count;
  logic [CfgSessions-1:0][1:0] ks_ready;
  logic [CfgSessions-1:0][1:0] rec_pend;
  logic [CfgSessions-1:0] sess_ok;

  // Template state
  logic [CfgTemplates-1:0] tmpl_loaded;
  logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid;
  logic [CfgTemplates-1:0] part_valid;
  logic [CfgTemplates-1:0] dirty;
  logic [CfgTemplates-1:0] tmpl_pend;
  logic [CfgTemplates-1:0] busy_q;
  logic [CfgTemplates-1:0] inst_match;
  logic [CfgTemplates-1:0] clear_match;

  // Jobs
  job_state_e state;
  logic job_kill;
  logic [SessW-1:0] job_sid;
  logic job_slot;
  logic job_single;
  logic [TmplIdxW-1:0] job_tmpl;
  logic job_other;
  rec_t job_rec;
  gblock_t h1;
  gblock_t h2;

  logic key_pop;
  logic key_empty;
  logic unused_key_full;
  logic [$clog2(4+1)-1:0] unused_key_count;
  logic [SessW+127:0] key_head;
  logic [PowW-1:0] pow_k;
  gblock_t pow_prev;
  logic [SessW-1:0] pow_sid;
  logic pow_finish;
  logic rec_job;

  logic [2*CfgSessions-1:0] rec_cand;
  logic [2*CfgSessions-1:0] rec_pick;
  logic rec_any;
  logic [SessW:0] rec_index;
  logic [GroupIdxW-1:0] idle_group;
  logic [GroupW-1:0] pend_group;
  logic [MemberW-1:0] pend_member;
  logic [TmplIdxW-1:0] pend_tmpl;

  // Keystream and chain of the record
  gblock_t [KsBlocksPerRecord-1:0] stream;
  logic [KsBlocksPerRecord-1:0] stream_have;
  logic [$clog2(KsBlocksPerRecord+1)-1:0] stream_next;
  logic [mz_aes_pkg::KsReadLatency:1][mz_aes_pkg::KsBlockW-1:0] ks_pipe_block;
  gblock_t [RecBlocks-1:0] chain;
  logic [RecBlocks-1:0] chain_valid;
  logic [BlkIdxW-1:0] chain_step;
  logic chain_wait;
  logic chain_req;
  logic chain_done;

  // Template scan
  logic [GroupIdxW-1:0] scan_group;
  logic [GroupW-1:0] scan_taken;
  logic [GroupW-1:0] scan_match;
  logic [MemberW-1:0] scan_member;
  logic [TmplIdxW-1:0] cur_tmpl;
  blk_desc_t cur_desc;
  logic [BodyBlocks-1:0] cur_blocks;
  logic desc_re;
  logic [TmplIdxW-1:0] desc_raddr;
  logic [$bits(blk_desc_t)+BodyBlocks-1:0] desc_rdata;

  // Template part
  logic [StoredRows-1:0][511:0] part_rows;
  logic [2:0] part_row;
  logic [RowLatency:1] part_pipe;
  logic [RowLatency:1][1:0] part_pipe_row;
  logic [BlkIdxW:0] part_step;
  gblock_t part_acc;
  gblock_t part_x;
  logic [BlkCountW:0] part_pow;
  gblock_t [MaxPatchedBlocks-2:0] part_power;
  logic part_row_req;

  logic pow_re;
  logic [PowAddrW-1:0] pow_raddr;
  gblock_t pow_rdata;
  logic pow_we;
  logic [PowAddrW-1:0] pow_waddr;
  logic part_we;

  logic lane_a_go;
  gblock_t lane_a_product;
  logic lane_a_done;
  logic [MulCtxW-1:0] lane_a_ctx;

  logic pass_valid;
  logic pass_ready;
  logic pass_busy;
  logic pass_row_req;
  logic [TmplIdxW-1:0] pass_row_tmpl;
  logic [1:0] pass_row_index;
  logic pass_slot_we;
  logic [TmplIdxW-1:0] pass_slot_tmpl;
  logic t0_re;
  logic [TmplIdxW-1:0] t0_raddr;
  gblock_t t0_rdata;

  function automatic logic [PowAddrW-1:0] pow_addr(input logic [SessW-1:0] sid,
                                                   input logic [PowW-1:0] k);
    return PowAddrW'(sid) * PowAddrW'(Powers) + PowAddrW'(k) - PowAddrW'(1);
  endfunction

  // Register the events
  always_ff @(posedge clk) begin
    if (rst) begin
      ev_inst  <= 1'b0;
      ev_clear <= 1'b0;
      ev_built <= 1'b0;
      ev_load  <= 1'b0;
    end else begin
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
    ev_built_sid <= SessW'(ks_pre.built_sid);
    ev_built_slot <= ks_pre.built_slot;
    ev_built_rec <= ks_pre.built_rec;
    ev_load_tmpl <= TmplIdxW'(tmpl.load_tmpl);
    ev_load_sid <= SessW'(tmpl.load_sid);
    ev_load_blocks <= tmpl.load_blocks;
    ev_load_desc <= patched_desc(tmpl.load_len, tmpl.load_blocks);
  end

  // Ascending indices of the patched blocks
  function automatic blk_desc_t patched_desc(input logic [TmplLenW-1:0] len,
                                             input logic [BodyBlocks-1:0] blocks);
    blk_desc_t desc;
    desc.len   = len;
    desc.count = '0;
    desc.index = '0;
    for (int b = 0; b < BodyBlocks; b++) begin
      if (blocks[b] && desc.count < BlkCountW'(MaxPatchedBlocks)) begin
        desc.index[desc.count[BlkCountW-2:0]] = BlkIdxW'(b);
        desc.count = desc.count + 1'b1;
      end
    end
    return desc;
  endfunction

  // Templates of the session of an install or a cleared keystream slot
  always_comb begin
    for (int t = 0; t < CfgTemplates; t++) begin
      inst_match[t]  = tmpl_sid[t] == ev_inst_sid;
      clear_match[t] = tmpl_sid[t] == ev_clear_sid;
    end
  end

  // Session state
  assign sess_ok = sess_active & sess_tls & pow_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      sess_active <= '0;
      sess_tls <= '0;
      pow_valid <= '0;
      key_count <= '0;
      ks_ready <= '0;
      rec_pend <= '0;
    end else begin
      // Powers count only when made from the newest key of the session
      for (int s = 0; s < CfgSessions; s++) begin
        logic add;
        logic done;
        add  = key.done && SessW'(key.done_sid) == SessW'(s);
        done = pow_finish && pow_sid == SessW'(s);
        key_count[s] <= key_count[s] + 2'(add) - 2'(done);
        if (add) begin
          pow_valid[s] <= 1'b0;
        end else if (done && key_count[s] == 2'd1) begin
          pow_valid[s] <= 1'b1;
        end
      end
      if (state == J_REC_START && !job_single) begin
        rec_pend[job_sid][job_slot] <= 1'b0;
      end
      if (ev_built) begin
        ks_ready[ev_built_sid][ev_built_slot] <= 1'b1;
        rec_pend[ev_built_sid][ev_built_slot] <= 1'b1;
      end
      if (ev_clear) begin
        ks_ready[ev_clear_sid][ev_clear_slot] <= 1'b0;
        rec_pend[ev_clear_sid][ev_clear_slot] <= 1'b0;
      end
      if (ev_inst) begin
        sess_active[ev_inst_sid] <= ev_inst_active;
        sess_tls[ev_inst_sid] <= ev_inst_active && ev_inst_tls;
        if (!ev_inst_active) begin
          ks_ready[ev_inst_sid] <= '0;
          rec_pend[ev_inst_sid] <= '0;
        end
      end
    end
  end

  // Template state
  always_ff @(posedge clk) begin
    if (rst) begin
      tmpl_loaded <= '0;
      tmpl_sid <= '0;
      part_valid <= '0;
      dirty <= '0;
      tmpl_pend <= '0;
      busy_q <= '0;
      slot_valid <= '0;
    end else begin
      busy_q <= tmpl_busy;
      tmpl_pend <= tmpl_pend | (tmpl_busy & ~busy_q);
      if (state == J_IDLE && key_empty && !rec_any && pend_group != '0) begin
        tmpl_pend[pend_tmpl] <= 1'b0;
      end
      if (state == J_REC_START) begin
        dirty <= '0;
      end
      if (state == J_PART_WRITE && !dirty[cur_tmpl] && !job_kill) begin
        part_valid[cur_tmpl] <= 1'b1;
      end
      if (pass_slot_we && !dirty[pass_slot_tmpl] && !job_kill) begin
        slot_valid[{pass_slot_tmpl, job_slot}] <= 1'b1;
      end
      if (ev_load) begin
        tmpl_loaded[ev_load_tmpl] <= 1'b1;
        tmpl_sid[ev_load_tmpl] <= ev_load_sid;
        part_valid[ev_load_tmpl] <= 1'b0;
        dirty[ev_load_tmpl] <= 1'b1;
        slot_valid[{ev_load_tmpl, 1'b0}] <= 1'b0;
        slot_valid[{ev_load_tmpl, 1'b1}] <= 1'b0;
      end
      for (int t = 0; t < CfgTemplates; t++) begin
        if (ev_clear && clear_match[t]) begin
          slot_valid[{TmplIdxW'(t), ev_clear_slot}] <= 1'b0;
        end
        if (ev_inst && inst_match[t]) begin
          slot_valid[{TmplIdxW'(t), 1'b0}] <= 1'b0;
          slot_valid[{TmplIdxW'(t), 1'b1}] <= 1'b0;
          part_valid[t] <= 1'b0;
        end
      end
    end
  end

  // Key queue: one entry for every install whose powers are not made yet
  mz_fifo #(
      .Width(SessW + 128),
      .Depth(4)
  ) u_keys (
      .clk  (clk),
      .rst  (rst),
      .push (key.done),
      .wdata({SessW'(key.done_sid), byte_order(key.h)}),
      .pop  (key_pop),
      .rdata(key_head),
      .empty(key_empty),
      .full (unused_key_full),
      .count(unused_key_count)
  );

  // The key interface carries byte 0 in the top bits
  function automatic gblock_t byte_order(input logic [127:0] value);
    gblock_t result;
    for (int k = 0; k < 16; k++) begin
      result[8*k+:8] = value[8*(15-k)+:8];
    end
    return result;
  endfunction

  assign key_pop = (state == J_IDLE) && !key_empty;

  // Pick a pending record of a ready session, lowest first
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      rec_cand[2*s+:2] = rec_pend[s] & ks_ready[s] & {2{sess_ok[s]}};
    end
  end

  assign rec_any  = rec_cand != '0;
  assign rec_pick = rec_cand & (~rec_cand + 1'b1);

  always_comb begin
    rec_index = '0;
    for (int i = 0; i < 2 * CfgSessions; i++) begin
      if (rec_pick[i]) begin
        rec_index = rec_index | (SessW + 1)'(i);
      end
    end
  end

  // Newly armed templates, one group of the pending flags a cycle
  assign pend_group = tmpl_pend[GroupW*idle_group+:GroupW];

  always_comb begin
    pend_member = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (pend_group[i]) begin
        pend_member = MemberW'(i);
      end
    end
  end

  assign pend_tmpl = TmplIdxW'(idle_group) * TmplIdxW'(GroupW) + TmplIdxW'(pend_member);

  always_ff @(posedge clk) begin
    if (rst) begin
      idle_group <= '0;
    end else if (state == J_IDLE && key_empty && !rec_any && pend_group == '0) begin
      idle_group <= (Groups > 1) ? idle_group + 1'b1 : '0;
    end
  end

  // Lane A: one product at a time for the powers, the chain and the template part
  always_comb begin
    lane_a_product = '0;
    lane_a_done = 1'b0;
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_PRE && res_tag[l].ctx != CtxFinish) begin
        lane_a_product = res_p[l];
        lane_a_done = 1'b1;
      end
    end
  end

  assign pow_finish = (state == J_POW_WAIT) && lane_a_done && pow_k == PowW'(Powers);
  assign rec_job = !(state inside {J_IDLE, J_POW_LOAD, J_POW_MUL, J_POW_WAIT});
  assign chain_req = rec_job && !chain_done && !chain_wait
      && stream_have[chain_step] && chain_valid[chain_step-1];

  always_comb begin
    mul_req[0] = 1'b0;
    mul_a[0]   = '0;
    mul_b[0]   = h1;
    lane_a_ctx = CtxChain;
    if (state == J_POW_MUL) begin
      mul_req[0] = 1'b1;
      mul_a[0]   = pow_prev;
      lane_a_ctx = CtxPowers;
    end else if (state == J_PART_MUL) begin
      mul_req[0] = 1'b1;
      mul_a[0]   = part_acc ^ part_x;
      lane_a_ctx = CtxPart;
    end else if (chain_req) begin
      mul_req[0] = 1'b1;
      mul_a[0]   = chain[chain_step-1] ^ stream[chain_step];
    end
  end

  assign mul_ctx[0] = lane_a_ctx;
  assign mul_ctx[1] = CtxFinish;
  assign lane_a_go  = mul_req[0] && mul_gnt[0];

  // Chain over the keystream, Y_0 = 0
  assign chain_done = chain_valid[RecBlocks-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      chain_valid <= '0;
      chain_step  <= '0;
      chain_wait  <= 1'b0;
    end else if (state == J_REC_START) begin
      chain_valid <= RecBlocks'(1);
      chain_step  <= BlkIdxW'(1);
      chain_wait  <= 1'b0;
    end else begin
      if (chain_req && mul_gnt[0] && state != J_POW_MUL && state != J_PART_MUL) begin
        chain_wait <= 1'b1;
      end
      if (chain_wait && lane_a_done) begin
        chain_wait <= 1'b0;
        chain_valid[chain_step] <= 1'b1;
        chain_step <= chain_step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == J_REC_START) begin
      chain[0] <= '0;
    end else if (chain_wait && lane_a_done) begin
      chain[chain_step] <= lane_a_product;
    end
  end

  // Keystream reads, one block a cycle
  assign ks_pre.req = (state == J_REC_STREAM) && stream_next < $bits(
      stream_next
  )'(KsBlocksPerRecord);
  assign ks_pre.sid = sid_t'(job_sid);
  assign ks_pre.slot = job_slot;
  assign ks_pre.block = mz_aes_pkg::KsBlockW'(stream_next);

  always_ff @(posedge clk) begin
    ks_pipe_block <= {ks_pipe_block[mz_aes_pkg::KsReadLatency-1:1], ks_pre.block};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_have <= '0;
      stream_next <= '0;
    end else if (state == J_REC_START) begin
      stream_have <= '0;
      stream_next <= '0;
    end else begin
      if (ks_pre.req && ks_pre.gnt) begin
        stream_next <= stream_next + 1'b1;
      end
      if (ks_pre.rsp) begin
        stream_have[ks_pipe_block[mz_aes_pkg::KsReadLatency]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ks_pre.rsp) begin
      stream[ks_pipe_block[mz_aes_pkg::KsReadLatency]] <= ks_pre.data;
    end
  end

  // Session powers: H^1 to H^18 for the precompute, H^1 to H^8 for host sends
  always_comb begin
    pow_re = 1'b0;
    pow_raddr = pow_addr(job_sid, PowW'(1));
    if (state == J_REC_START) begin
      pow_re = 1'b1;
    end else if (state == J_REC_KEY) begin
      pow_re = 1'b1;
      pow_raddr = pow_addr(job_sid, PowW'(2));
    end else if (state == J_PART_POW) begin
      pow_re = 1'b1;
      pow_raddr = pow_addr(
        job_sid,
        PowW'(record_blocks(
          cur_desc.len)) + PowW'(1) - PowW'(cur_desc.index[part_pow[BlkCountW-2:0]])
      );
    end
  end

  assign pow_we = (state == J_POW_LOAD) || (state == J_POW_WAIT && lane_a_done);
  assign pow_waddr = pow_addr(pow_sid, pow_k);

  mz_ram_1r1w #(
      .Depth(CfgSessions * Powers),
      .Width(128)
  ) u_pow (
      .clk(clk),
      .we(pow_we),
      .waddr(pow_waddr),
      .wdata((state == J_POW_LOAD) ? pow_prev : lane_a_product),
      .re(pow_re),
      .raddr(pow_raddr),
      .rdata(pow_rdata)
  );

  assign hs_pow_we = pow_we && pow_k <= PowW'(HsChains);
  assign hs_pow_waddr = {pow_sid, HsChainW'(pow_k - 1'b1)};
  assign hs_pow_wdata = (state == J_POW_LOAD) ? pow_prev : lane_a_product;

  // Template descriptors and template parts
  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width($bits(blk_desc_t) + BodyBlocks)
  ) u_desc (
      .clk(clk),
      .we(ev_load),
      .waddr(ev_load_tmpl),
      .wdata({ev_load_desc, ev_load_blocks}),
      .re(desc_re),
      .raddr(desc_raddr),
      .rdata(desc_rdata)
  );

  assign part_we = (state == J_PART_WRITE);

  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width(128)
  ) u_part (
      .clk(clk),
      .we(part_we),
      .waddr(cur_tmpl),
      .wdata(part_acc),
      .re(t0_re),
      .raddr(t0_raddr),
      .rdata(t0_rdata)
  );

  assign tpow_we = part_we;
  assign tpow_waddr = cur_tmpl;
  assign tpow_wdata = '{desc: cur_desc, power: {pow_rdata, part_power[2:0]}};

  // Templates of the job's session in the scanned group
  always_comb begin
    for (int i = 0; i < GroupW; i++) begin
      logic [TmplIdxW-1:0] t;
      t = TmplIdxW'(scan_group) * TmplIdxW'(GroupW) + TmplIdxW'(i);
      scan_match[i] = tmpl_busy[t] && tmpl_loaded[t] && tmpl_sid[t] == job_sid && !scan_taken[i]
          && (!job_single || t == job_tmpl);
    end
    scan_member = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (scan_match[i]) begin
        scan_member = MemberW'(i);
      end
    end
  end

  assign desc_re = (state == J_SCAN) && scan_match != '0;
  assign desc_raddr = TmplIdxW'(scan_group) * TmplIdxW'(GroupW) + TmplIdxW'(scan_member);

  // Template-part rows
  assign part_row_req = (state == J_PART_ROWS)
      && ((TmplLenW + 1)'(part_row) << 6) < (TmplLenW + 1)'(cur_desc.len);

  always_comb begin
    tmpl.row_req   = pass_row_req;
    tmpl.row_tmpl  = tmpl_t'(pass_row_tmpl);
    tmpl.row_index = pass_row_index;
    if (state == J_PART_ROWS) begin
      tmpl.row_req   = part_row_req;
      tmpl.row_tmpl  = tmpl_t'(cur_tmpl);
      tmpl.row_index = part_row[1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      part_pipe <= '0;
    end else begin
      part_pipe <= {part_pipe[RowLatency-1:1], part_row_req && tmpl.row_gnt};
    end
  end

  always_ff @(posedge clk) begin
    part_pipe_row <= {part_pipe_row[RowLatency-1:1], part_row[1:0]};
    if (part_pipe[RowLatency]) begin
      part_rows[part_pipe_row[RowLatency]] <= tmpl.row_data;
    end
  end

  // Horner input: AAD, body blocks with patched ones as zeros, length
  always_comb begin
    logic [BlkIdxW-1:0] n;
    logic [BlkIdxW-1:0] b;
    gblock_t data;
    n = record_blocks(cur_desc.len);
    b = BlkIdxW'(part_step - 1'b1);
    data = '0;
    if (b < BlkIdxW'(BodyBlocks)) begin
      data = part_rows[b[BlkIdxW-2:2]][128*b[1:0]+:128];
    end
    if (part_step == '0) begin
      part_x = aad_block(cur_desc.len);
    end else if (part_step > (BlkIdxW + 1)'(n)) begin
      part_x = length_block(cur_desc.len);
    end else if (b < BlkIdxW'(BodyBlocks) && cur_blocks[b[BlkIdxW-2:0]]) begin
      part_x = '0;
    end else begin
      part_x = record_bytes(data, b, cur_desc.len, 1'b1);
    end
  end

  // Job control
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= J_IDLE;
      job_kill <= 1'b0;
      job_sid <= '0;
      job_slot <= 1'b0;
      job_single <= 1'b0;
      job_tmpl <= '0;
      job_other <= 1'b0;
      pow_sid <= '0;
      pow_k <= '0;
      scan_group <= '0;
      scan_taken <= '0;
      part_row <= '0;
      part_step <= '0;
      part_pow <= '0;
    end else begin
      unique case (state)
        J_IDLE: begin
          job_kill <= 1'b0;
          if (!key_empty) begin
            state   <= J_POW_LOAD;
            pow_sid <= key_head[SessW+127:128];
            pow_k   <= PowW'(1);
          end else if (rec_any) begin
            state <= J_REC_START;
            job_sid <= rec_index[SessW:1];
            job_slot <= rec_index[0];
            job_single <= 1'b0;
            job_other <= 1'b0;
          end else if (pend_group != '0) begin
            // A newly armed template gets both slots of its session
            if (sess_ok[tmpl_sid[pend_tmpl]] && tmpl_loaded[pend_tmpl]
                && ks_ready[tmpl_sid[pend_tmpl]] != '0) begin
              state <= J_REC_START;
              job_sid <= tmpl_sid[pend_tmpl];
              job_slot <= !ks_ready[tmpl_sid[pend_tmpl]][0];
              job_single <= 1'b1;
              job_tmpl <= pend_tmpl;
              job_other <= ks_ready[tmpl_sid[pend_tmpl]] == 2'b11;
            end
          end
        end
        J_POW_LOAD: begin
          pow_k <= PowW'(2);
          state <= J_POW_MUL;
        end
        J_POW_MUL: begin
          if (lane_a_go) begin
            state <= J_POW_WAIT;
          end
        end
        J_POW_WAIT: begin
          if (lane_a_done) begin
            if (pow_k == PowW'(Powers)) begin
              state <= J_IDLE;
            end else begin
              pow_k <= pow_k + 1'b1;
              state <= J_POW_MUL;
            end
          end
        end
        J_REC_START: begin
          state <= J_REC_KEY;
          scan_group <= '0;
          scan_taken <= '0;
        end
        J_REC_KEY: begin
          state <= J_REC_STREAM;
        end
        J_REC_STREAM: begin
          if (stream_have == '1) begin
            state <= J_SCAN;
          end
        end
        J_SCAN: begin
          if (job_kill) begin
            state <= J_DRAIN;
          end else if (scan_match != '0) begin
            scan_taken[scan_member] <= 1'b1;
            cur_tmpl <= desc_raddr;
            state <= J_DESC;
          end else if (scan_group == GroupIdxW'(Groups - 1)) begin
            state <= J_DRAIN;
          end else begin
            scan_group <= scan_group + 1'b1;
            scan_taken <= '0;
          end
        end
        J_DESC: begin
          state <= part_valid[cur_tmpl] ? J_FEED : J_PART_WAIT;
          part_row <= '0;
        end
        J_FEED: begin
          if (pass_ready) begin
            state <= J_SCAN;
          end
        end
        J_PART_WAIT: begin
          if (!pass_busy && chain_done) begin
            state <= J_PART_ROWS;
          end
        end
        J_PART_ROWS: begin
          if (!part_row_req || tmpl.row_gnt) begin
            part_row <= part_row + 1'b1;
            if (part_row == 3'(StoredRows - 1)) begin
              state <= J_PART_DATA;
            end
          end
        end
        J_PART_DATA: begin
          if (part_pipe == '0 && !chain_wait) begin
            state <= J_PART_MUL;
            part_step <= '0;
          end
        end
        J_PART_MUL: begin
          if (lane_a_go) begin
            state <= J_PART_PROD;
          end
        end
        J_PART_PROD: begin
          if (lane_a_done) begin
            if (part_step == (BlkIdxW + 1)'(record_blocks(cur_desc.len)) + 1'b1) begin
              state <= J_PART_POW;
              part_pow <= '0;
            end else begin
              part_step <= part_step + 1'b1;
              state <= J_PART_MUL;
            end
          end
        end
        J_PART_POW: begin
          part_pow <= part_pow + 1'b1;
          if (part_pow == (BlkCountW + 1)'(MaxPatchedBlocks - 1)) begin
            state <= J_PART_WRITE;
          end
        end
        J_PART_WRITE: begin
          state <= J_FEED;
        end
        J_DRAIN: begin
          if (!pass_busy && chain_done && !chain_wait) begin
            if (job_other && !job_kill) begin
              state <= J_REC_START;
              job_slot <= 1'b1;
              job_other <= 1'b0;
            end else begin
              state <= J_IDLE;
            end
          end
        end
        default: state <= J_IDLE;
      endcase

      // Stop the job when its session or keystream slot changes under it
      if (rec_job && (
          (ev_inst && ev_inst_sid == job_sid)
          || (ev_clear && ev_clear_sid == job_sid && ev_clear_slot == job_slot))) begin
        job_kill <= 1'b1;
      end
    end
  end

  // Job data captured along the way
  always_ff @(posedge clk) begin
    if (state == J_IDLE) begin
      pow_prev <= key_head[127:0];
    end else if (state == J_POW_WAIT && lane_a_done) begin
      pow_prev <= lane_a_product;
    end
    if (state == J_IDLE) begin
      h1 <= key_head[127:0];
    end else if (state == J_REC_KEY) begin
      h1 <= pow_rdata;
    end else if (state == J_POW_LOAD) begin
      h1 <= pow_prev;
    end
    if (state == J_REC_STREAM && stream_next == '0) begin
      h2 <= pow_rdata;
    end
    if (state == J_DESC) begin
      {cur_desc, cur_blocks} <= desc_rdata;
    end
    if (state == J_PART_DATA) begin
      part_acc <= '0;
    end
    if (state == J_PART_PROD && lane_a_done) begin
      part_acc <= lane_a_product;
    end
    if (state == J_PART_POW && part_pow != '0) begin
      part_power[part_pow[BlkCountW-2:0]-1'b1] <= pow_rdata;
    end
  end

  // The record number of the slot comes with the first keystream read
  mz_ram_1r1w #(
      .Depth(2 * CfgSessions),
      .Width(RecW)
  ) u_rec (
      .clk(clk),
      .we(ev_built),
      .waddr({ev_built_sid, ev_built_slot}),
      .wdata(ev_built_rec),
      .re(state == J_REC_START),
      .raddr({job_sid, job_slot}),
      .rdata(job_rec)
  );

  assign pass_valid = (state == J_FEED);

  mz_ghash_pass u_pass (
      .clk(clk),
      .rst(rst),
      .job_slot(job_slot),
      .job_rec(job_rec),
      .stream(stream),
      .chain(chain),
      .chain_valid(chain_valid),
      .h2(h2),
      .tmpl_valid(pass_valid),
      .tmpl_ready(pass_ready),
      .tmpl_index(cur_tmpl),
      .tmpl_desc(cur_desc),
      .tmpl_blocks(cur_blocks),
      .busy(pass_busy),
      .row_req(pass_row_req),
      .row_gnt(tmpl.row_gnt && state != J_PART_ROWS),
      .row_tmpl(pass_row_tmpl),
      .row_index(pass_row_index),
      .row_data(tmpl.row_data),
      .mul_req(mul_req[1]),
      .mul_gnt(mul_gnt[1]),
      .mul_a(mul_a[1]),
      .mul_b(mul_b[1]),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag),
      .t0_re(t0_re),
      .t0_raddr(t0_raddr),
      .t0_rdata(t0_rdata),
      .slot_we(pass_slot_we),
      .slot_waddr(slot_waddr),
      .slot_wdata(slot_wdata),
      .slot_tmpl(pass_slot_tmpl)
  );

  assign slot_we = pass_slot_we;
endmodule
