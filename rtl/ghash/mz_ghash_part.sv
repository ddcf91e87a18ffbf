// Template parts of the precompute

module mz_ghash_part
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned GroupW = (CfgTemplates < 32) ? CfgTemplates : 32,
    localparam int unsigned Groups = CfgTemplates / GroupW,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned MemberW = (GroupW > 1) ? $clog2(GroupW) : 1,
    localparam int unsigned PowAddrW = $clog2(CfgSessions * Powers),
    localparam int unsigned RowW = $clog2(StoredRows + 1),
    localparam int unsigned PowerCountW = $clog2(4 + 1)
) (
    input logic clk,
    input logic rst,

    // Template and session state
    input logic [CfgTemplates-1:0] tmpl_busy,
    input logic [CfgTemplates-1:0] tmpl_loaded,
    input logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid,
    input logic [CfgTemplates-1:0][LoadW-1:0] load_count,
    input logic [CfgTemplates-1:0] part_valid,
    input logic [CfgSessions-1:0] sess_ok,
    input logic inst,
    input logic [SessW-1:0] inst_sid,

    // Descriptors, written at each load
    input logic desc_we,
    input logic [TmplIdxW-1:0] desc_waddr,
    input logic [$bits(blk_desc_t)+BodyBlocks-1:0] desc_wdata,

    // Session powers
    output logic pow_re,
    output logic [PowAddrW-1:0] pow_raddr,
    input gblock_t pow_rdata,

    // Template rows
    output logic row_req,
    input logic row_gnt,
    output logic [TmplIdxW-1:0] row_tmpl,
    output logic [1:0] row_index,
    input logic [511:0] row_data,

    // Products on one multiplier request
    output logic mul_req,
    input logic mul_gnt,
    output gblock_t mul_a,
    output gblock_t mul_b,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag,

    // Finished parts
    output logic part_we,
    output logic [TmplIdxW-1:0] part_tmpl,
    output logic [SessW-1:0] part_sid,
    output logic [LoadW-1:0] part_load,
    output logic part_dead,
    output gblock_t part_value,
    output tpow_t part_tpow,

    // Part writes that have left the engine, predecoded
    input logic done_valid,
    input logic [Groups-1:0] done_group,
    input logic [2*GroupW-1:0] done_member
);
  localparam logic [MulCtxW-1:0] CtxPart = MulCtxW'(BuildContexts + 1);

  typedef enum logic [2:0] {
    F_IDLE,
    F_DESC,
    F_ROWS,
    F_WAIT,
    F_FULL
  } fetch_e;

  typedef struct packed {
    logic [TmplIdxW-1:0] tmpl;
    logic [SessW-1:0] sid;
    logic [LoadW-1:0] load;
    blk_desc_t desc;
    logic [BodyBlocks-1:0] blocks;
  } job_t;

  typedef struct packed {
    logic first;
    logic last;
  } step_t;

  typedef struct packed {
    job_t job;
    logic dead;
    gblock_t [MaxPatchedBlocks-1:0] power;
  } done_t;

  // Pick
  logic [GroupIdxW-1:0] group;
  logic [GroupW-1:0] need;
  logic [GroupW-1:0] need_q;
  logic [Groups-1:0] group_want;
  logic [GroupIdxW-1:0] group_skip;
  logic [GroupIdxW-1:0] scan_group;
  logic [GroupIdxW-1:0] look_group;
  logic [GroupW-1:0] look_free;
  logic [GroupW-1:0][SessW-1:0] look_sid;
  logic [MemberW-1:0] member;
  logic [TmplIdxW-1:0] pick_tmpl;
  logic pick;
  logic [CfgTemplates-1:0] started;
  logic [GroupW-1:0] pick_member;
  logic [MulLatency+1:0] inst_recent;
  logic [SessW-1:0] inst_recent_sid;

  // Fetch
  fetch_e fetch;
  job_t fetch_job;
  logic fetch_dead;
  logic [RowW-1:0] fetch_row;
  logic [RowW-1:0] fetch_rows;
  logic [RowLatency:1] row_pipe;
  logic [RowLatency:1][1:0] row_pipe_index;
  logic [$bits(blk_desc_t)+BodyBlocks-1:0] desc_rdata;
  logic [1:0][StoredRows-1:0][511:0] rows;
  logic fetch_buf;

  // Issue
  logic issue_valid;
  job_t issue_job;
  logic issue_dead;
  logic issue_buf;
  logic [StepW:0] power_left;
  logic power_read_q;
  logic [PowAddrW-1:0] power_addr;
  gblock_t power_head;
  logic power_empty;
  logic unused_power_full;
  logic [PowerCountW-1:0] power_count;
  logic [StepW:0] issue_step;
  logic [StepW:0] issue_steps;
  gblock_t issue_x;
  gblock_t [MaxPatchedBlocks-1:0] issue_power;
  logic issue_go;
  logic issue_last;
  logic take;

  // Return
  logic [MulLatency:1] ret_valid;
  step_t [MulLatency:1] ret_step;
  logic ret_any;
  gblock_t ret_p;
  gblock_t acc;
  logic done_push;
  done_t done_wdata;
  done_t done_head;
  logic done_empty;
  logic unused_done_full;
  logic [1:0] unused_done_count;

  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width($bits(blk_desc_t) + BodyBlocks)
  ) u_desc (
      .clk(clk),
      .we(desc_we),
      .waddr(desc_waddr),
      .wdata(desc_wdata),
      .re(pick),
      .raddr(pick_tmpl),
      .rdata(desc_rdata)
  );

  // Mark the groups that hold an armed template without a part, so the scan
  // goes straight to the next such group. The session check is left to the
  // scan, because it would take a session lookup for every template.
  always_ff @(posedge clk) begin
    if (rst) begin
      group_want <= '0;
    end else begin
      for (int g = 0; g < Groups; g++) begin
        group_want[g] <= (tmpl_busy[GroupW*g+:GroupW] & tmpl_loaded[GroupW*g+:GroupW]
            & ~part_valid[GroupW*g+:GroupW] & ~started[GroupW*g+:GroupW]) != '0;
      end
    end
  end

  always_comb begin
    group_skip = scan_group + 1'b1;
    for (int k = Groups - 1; k >= 1; k--) begin
      if (group_want[GroupIdxW'(scan_group+GroupIdxW'(k))]) begin
        group_skip = scan_group + GroupIdxW'(k);
      end
    end
  end

  // Armed templates without a part, one group a cycle: the template state
  // and sessions of the group, then their sessions' powers, then the pick.
  // The needs can be two cycles old, and the descriptor stage checks the
  // session again for that reason. The scan moves on in every cycle and comes
  // back to a group that still has needs.
  always_ff @(posedge clk) begin
    for (int i = 0; i < GroupW; i++) begin
      logic [TmplIdxW-1:0] t;
      t = TmplIdxW'({scan_group, MemberW'(i)});
      look_free[i] <= tmpl_busy[t] && tmpl_loaded[t] && !part_valid[t] && !started[t];
      look_sid[i]  <= tmpl_sid[t];
    end
  end

  always_comb begin
    for (int i = 0; i < GroupW; i++) begin
      need[i] = look_free[i] && sess_ok[look_sid[i]];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      group <= '0;
      look_group <= '0;
      scan_group <= '0;
      need_q <= '0;
    end else begin
      look_group <= scan_group;
      group <= look_group;
      scan_group <= (Groups > 1) ? group_skip : '0;
      need_q <= need;
    end
  end

  always_comb begin
    member = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (need_q[i]) begin
        member = MemberW'(i);
      end
    end
  end

  assign pick_member = need_q & (~need_q + 1'b1);

  assign pick_tmpl = TmplIdxW'({group, member});
  assign pick = fetch == F_IDLE && need_q != '0;

  // Fetch the descriptor and rows into the free buffer
  always_ff @(posedge clk) begin
    if (rst) begin
      fetch <= F_IDLE;
      fetch_buf <= 1'b0;
      fetch_row <= '0;
      row_pipe <= '0;
    end else begin
      row_pipe <= {row_pipe[RowLatency-1:1], row_req && row_gnt};
      unique case (fetch)
        F_IDLE: begin
          if (pick) begin
            fetch <= F_DESC;
          end
        end
        F_DESC: begin
          fetch <= F_ROWS;
          fetch_row <= '0;
        end
        F_ROWS: begin
          if (fetch_row == fetch_rows) begin
            fetch <= F_WAIT;
          end else if (row_gnt) begin
            fetch_row <= fetch_row + 1'b1;
          end
        end
        F_WAIT: begin
          if (row_pipe == '0) begin
            fetch <= F_FULL;
          end
        end
        F_FULL: begin
          if (take) begin
            fetch <= F_IDLE;
            fetch_buf <= !fetch_buf;
          end
        end
        default: fetch <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      fetch_job.tmpl <= pick_tmpl;
    end
    if (fetch == F_DESC) begin
      fetch_job.sid <= tmpl_sid[fetch_job.tmpl];
      fetch_job.load <= load_count[fetch_job.tmpl];
      {fetch_job.desc, fetch_job.blocks} <= desc_rdata;
      fetch_rows <= RowW'((TmplLenW'(desc_rdata[$bits(
          desc_rdata
      )-1-:TmplLenW]) + TmplLenW'(63)) >> 6);
    end
    row_pipe_index <= {row_pipe_index[RowLatency-1:1], row_index};
    if (row_pipe[RowLatency]) begin
      rows[fetch_buf][row_pipe_index[RowLatency]] <= row_data;
    end
  end

  assign row_req   = fetch == F_ROWS && fetch_row != fetch_rows;
  assign row_tmpl  = fetch_job.tmpl;
  assign row_index = fetch_row[1:0];

  // A session install during the work voids it
  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_dead <= 1'b0;
      issue_dead <= 1'b0;
    end else begin
      if (pick) begin
        fetch_dead <= 1'b0;
      end else if (inst && inst_sid == (fetch == F_DESC ? tmpl_sid[fetch_job.tmpl] : fetch_job.sid))
      begin
        fetch_dead <= 1'b1;
      end else if (fetch == F_DESC && !sess_ok[tmpl_sid[fetch_job.tmpl]]) begin
        fetch_dead <= 1'b1;
      end
      if (take) begin
        issue_dead <= fetch_dead || (inst && inst_sid == fetch_job.sid);
      end else if (inst && inst_sid == issue_job.sid) begin
        issue_dead <= 1'b1;
      end
    end
  end

  // Issue AAD, body and length block, one product a cycle
  assign take = fetch == F_FULL && (!issue_valid || (issue_go && issue_last));
  assign issue_last = issue_step == issue_steps;
  assign issue_go = mul_req && mul_gnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      issue_valid <= 1'b0;
      issue_step  <= '0;
    end else if (take) begin
      issue_valid <= 1'b1;
      issue_step  <= '0;
    end else if (issue_go) begin
      issue_step <= issue_step + 1'b1;
      if (issue_last) begin
        issue_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      issue_job   <= fetch_job;
      issue_buf   <= fetch_buf;
      issue_steps <= (StepW + 1)'(record_blocks(fetch_job.desc.len)) + 1'b1;
    end
  end

  // Powers H^(n + 2) down to H^1 are read in order, a few steps ahead of the
  // products, so that the RAM address is a plain counter
  always_ff @(posedge clk) begin
    if (rst) begin
      power_left   <= '0;
      power_read_q <= 1'b0;
    end else begin
      power_read_q <= pow_re;
      if (take) begin
        power_left <= (StepW + 1)'(record_blocks(fetch_job.desc.len)) + (StepW + 1)'(2);
      end else if (pow_re) begin
        power_left <= power_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      power_addr <= PowAddrW'(fetch_job.sid) * PowAddrW'(Powers) +
          PowAddrW'(record_blocks(fetch_job.desc.len)) + PowAddrW'(1);
    end else if (pow_re) begin
      power_addr <= power_addr - 1'b1;
    end
  end

  assign pow_re = issue_valid && power_left != '0
      && (PowerCountW + 1)'(power_count) + (PowerCountW + 1)'(power_read_q) < (PowerCountW + 1)'(3);
  assign pow_raddr = power_addr;

  mz_fifo #(
      .Width(128),
      .Depth(4)
  ) u_powers (
      .clk  (clk),
      .rst  (rst),
      .push (power_read_q),
      .wdata(pow_rdata),
      .pop  (issue_go),
      .rdata(power_head),
      .empty(power_empty),
      .full (unused_power_full),
      .count(power_count)
  );

  always_comb begin
    logic [BlkIdxW-1:0] b;
    gblock_t data;
    b = BlkIdxW'(issue_step - 1'b1);
    data = '0;
    if (b < BlkIdxW'(BodyBlocks)) begin
      data = rows[issue_buf][b[BlkIdxW-2:2]][128*b[1:0]+:128];
    end
    if (issue_step == '0) begin
      issue_x = aad_block(issue_job.desc.len);
    end else if (issue_last) begin
      issue_x = length_block(issue_job.desc.len);
    end else if (b < BlkIdxW'(BodyBlocks) && issue_job.blocks[b[BlkIdxW-2:0]]) begin
      issue_x = '0;
    end else begin
      issue_x = record_bytes(data, b, issue_job.desc.len, 1'b1);
    end
  end

  assign mul_req = issue_valid && !power_empty;
  assign mul_a   = issue_x;
  assign mul_b   = power_head;

  // Keep the powers of the patched blocks for the fire-time correction
  always_ff @(posedge clk) begin
    if (take) begin
      issue_power <= '0;
    end else if (issue_go) begin
      for (int k = 0; k < MaxPatchedBlocks; k++) begin
        if (BlkCountW'(k) < issue_job.desc.count
            && issue_step == (StepW + 1)'(issue_job.desc.index[k]) + 1'b1) begin
          issue_power[k] <= power_head;
        end
      end
    end
  end

  // Products come back in issue order
  always_ff @(posedge clk) begin
    if (rst) begin
      ret_valid <= '0;
    end else begin
      ret_valid <= {ret_valid[MulLatency-1:1], issue_go};
    end
  end

  always_ff @(posedge clk) begin
    ret_step <= {ret_step[MulLatency-1:1], step_t'{first: issue_step == '0, last: issue_last}};
  end

  always_comb begin
    ret_any = 1'b0;
    ret_p   = '0;
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_PRE && res_tag[l].ctx == CtxPart) begin
        ret_any = 1'b1;
        ret_p   = res_p[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid[MulLatency]) begin
      acc <= ret_step[MulLatency].first ? ret_p : acc ^ ret_p;
    end
  end

  assign done_push = issue_go && issue_last;
  assign done_wdata = '{
          job: issue_job,
          dead: issue_dead || (inst && inst_sid == issue_job.sid),
          power: issue_power
      };

  mz_fifo #(
      .Width($bits(done_t)),
      .Depth(2)
  ) u_done (
      .clk  (clk),
      .rst  (rst),
      .push (done_push),
      .wdata(done_wdata),
      .pop  (part_we),
      .rdata(done_head),
      .empty(done_empty),
      .full (unused_done_full),
      .count(unused_done_count)
  );

  assign part_we = ret_valid[MulLatency] && ret_step[MulLatency].last;
  assign part_tmpl = done_head.job.tmpl;
  assign part_sid = done_head.job.sid;
  assign part_load = done_head.job.load;
  assign part_dead = done_head.dead || (inst_recent != '0 && inst_recent_sid == done_head.job.sid);
  assign part_value = acc ^ ret_p;
  assign part_tpow = '{desc: done_head.job.desc, power: done_head.power};

  // An install voids the parts whose products are still in the multiplier
  always_ff @(posedge clk) begin
    if (rst) begin
      inst_recent <= '0;
    end else if (inst) begin
      inst_recent <= '1;
    end else begin
      inst_recent <= inst_recent >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (inst) begin
      inst_recent_sid <= inst_sid;
    end
  end

  // A template stays taken until its part is written or voided. Both updates
  // go by group and member, so that no index is decoded 512 ways.
  always_ff @(posedge clk) begin
    if (rst) begin
      started <= '0;
    end else begin
      for (int t = 0; t < CfgTemplates; t++) begin
        if (pick && group == GroupIdxW'(t / GroupW) && pick_member[t%GroupW]) begin
          started[t] <= 1'b1;
        end
        if (done_valid && done_group[t/GroupW] && done_member[2*(t%GroupW)]) begin
          started[t] <= 1'b0;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ret;
  assign unused_ret = ret_any ^ done_empty;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
