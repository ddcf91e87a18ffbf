// Template scanner of the record builds

module mz_ghash_scan
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1,
    localparam int unsigned GroupW = (CfgTemplates < 32) ? CfgTemplates : 32,
    localparam int unsigned Groups = CfgTemplates / GroupW,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned MemberW = (GroupW > 1) ? $clog2(GroupW) : 1
) (
    input logic clk,
    input logic rst,

    // Contexts to scan, in start order
    input logic start_valid,
    input logic [CtxW-1:0] start_ctx,
    input logic [SessW-1:0] start_sid,
    input logic start_slot,
    input logic start_all,
    input logic [BuildContexts-1:0] killed,

    // Template state
    input logic [CfgTemplates-1:0] tmpl_busy,
    input logic [CfgTemplates-1:0] tmpl_loaded,
    input logic [CfgTemplates-1:0][SessW-1:0] tmpl_sid,
    input logic [CfgTemplates-1:0] part_valid,
    input logic [2*CfgTemplates-1:0] slot_valid,

    // Listed templates, one a cycle
    input logic room,
    output logic out_valid,
    output logic [CtxW-1:0] out_ctx,
    output logic [TmplIdxW-1:0] out_tmpl,
    output logic done_valid,
    output logic [CtxW-1:0] done_ctx
);
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [SessW-1:0] sid;
    logic slot;
    logic all;
  } job_t;

  job_t queue_wdata;
  logic queue_pop;
  job_t queue_head;
  logic queue_empty;
  logic unused_queue_full;
  logic [$clog2(BuildContexts+1)-1:0] unused_queue_count;

  logic active;
  job_t job;
  job_t job_next;
  logic [GroupIdxW-1:0] group;
  logic [GroupIdxW-1:0] group_after;
  logic advance;
  logic finish;
  logic [GroupW-1:0] match;
  logic [GroupW-1:0] match_next;
  logic [GroupW-1:0] match_first;
  logic [GroupW-1:0] match_following;
  logic [GroupW-1:0] below;
  logic [GroupW-1:0] lowest;
  logic [MemberW-1:0] member;
  logic take;
  logic last_pick;
  logic last_group;

  // One context is scanned at a time, the others wait here
  mz_fifo #(
      .Width($bits(job_t)),
      .Depth(BuildContexts)
  ) u_queue (
      .clk  (clk),
      .rst  (rst),
      .push (start_valid),
      .wdata(queue_wdata),
      .pop  (queue_pop),
      .rdata(queue_head),
      .empty(queue_empty),
      .full (unused_queue_full),
      .count(unused_queue_count)
  );

  assign queue_wdata = '{ctx: start_ctx, sid: start_sid, slot: start_slot, all: start_all};
  assign queue_pop = !active && !queue_empty;

  // Armed templates of the session with a template part and without a valid
  // slot for the record, so that no finish waits for a part. A
  // build after a clear takes every armed template, because the slot bits
  // of the clear are still being cleared when its scan starts.
  assign advance = active && !killed[job.ctx] && (match == '0 || (take && last_pick));
  assign job_next = queue_pop ? queue_head : job;

  // Form the first group of a new job and the next group of the current one
  // side by side, and choose late, because the pop reaches every lane
  always_comb begin
    for (int i = 0; i < GroupW; i++) begin
      logic [TmplIdxW-1:0] t;
      match_first[i] = tmpl_busy[i] && tmpl_loaded[i] && part_valid[i]
          && tmpl_sid[i] == queue_head.sid
          && (queue_head.all || !slot_valid[{TmplIdxW'(i), queue_head.slot}]);
      t = TmplIdxW'({group_after, MemberW'(i)});
      match_following[i] = tmpl_busy[t] && tmpl_loaded[t] && part_valid[t] && tmpl_sid[t] == job.sid
          && (job.all || !slot_valid[{t, job.slot}]);
    end
  end

  assign match_next = queue_pop ? match_first : match_following;

  // Find the members below each match by a prefix OR in log2 steps, so the
  // pick and its last-pick test need no carry chain across the group
  always_comb begin
    logic [GroupW-1:0] prefix;
    prefix = match << 1;
    for (int step = 1; step < GroupW; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    below = prefix;
  end

  assign lowest = match & ~below;

  always_comb begin
    member = '0;
    for (int i = 0; i < GroupW; i++) begin
      if (lowest[i]) begin
        member = member | MemberW'(i);
      end
    end
  end

  assign take = active && match != '0 && room && !killed[job.ctx];
  assign last_pick = (match & below) == '0;
  assign last_group = group == GroupIdxW'(Groups - 1);
  assign finish = active && (killed[job.ctx] || (advance && last_group));

  // Keep the group after the current one in a register of its own
  always_ff @(posedge clk) begin
    if (rst) begin
      active <= 1'b0;
      group <= '0;
      group_after <= GroupIdxW'(1);
    end else if (queue_pop) begin
      active <= 1'b1;
      group <= '0;
      group_after <= GroupIdxW'(1);
    end else if (finish) begin
      active <= 1'b0;
    end else if (advance) begin
      group <= group_after;
      group_after <= group_after + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    job <= job_next;
    if (queue_pop || (advance && !last_group)) begin
      match <= match_next;
    end else if (take) begin
      match <= match & ~lowest;
    end
  end

  assign out_valid = take;
  assign out_ctx = job.ctx;
  assign out_tmpl = TmplIdxW'({group, member});
  assign done_valid = finish;
  assign done_ctx = job.ctx;
endmodule
