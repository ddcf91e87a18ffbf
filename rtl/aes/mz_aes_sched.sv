// AES job scheduler

// Every cycle at most one block enters the pipeline: the hash key block of an
// install first, then record rebuilds and host-send jobs taking turns block by
// block. A host-send block is issued only against a free entry of the output
// FIFO, counting blocks still in the pipeline, because the pipeline cannot
// stall.
module mz_aes_sched
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    localparam int unsigned SessW   = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned CreditW = $clog2(JobFifoDepth + 3)
) (
    input logic clk,
    input logic rst,

    // Session state
    input logic [CfgSessions-1:0] sess_aes256,
    input gen_t [CfgSessions-1:0] sess_gen,
    input logic base_we,
    input logic [SessW-1:0] base_wsid,
    input block_t base_wdata,

    // Hash key block
    input logic hash_valid,
    output logic hash_ready,
    input blk_tag_t hash_tag,
    input block_t hash_block,
    output logic hash_done,
    output block_t hash_result,

    // Record rebuilds picked by the keystream buffer
    input logic rb_valid,
    output logic rb_ready,
    input sid_t rb_sid,
    input logic rb_slot,
    input rec_t rb_rec,
    input ks_block_t rb_first,
    input ks_block_t rb_last,

    // Rebuilt blocks to the keystream buffer
    output logic wr_valid,
    output blk_tag_t wr_tag,
    output block_t wr_data,
    output rec_t wr_rec,

    mz_ks_job_if.dst job,

    // Pipeline
    output logic pipe_valid,
    output block_t pipe_state,
    output blk_tag_t pipe_tag,
    input logic out_valid,
    input block_t out_state,
    input blk_tag_t out_tag
);
  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_RUN
  } eng_state_e;

  // Rebuilds of two blocks can follow each other every four cycles, so the
  // record FIFO covers the pipeline depth at that rate
  localparam int unsigned RecFifoDepth = 8;

  eng_state_e rb_state;
  sid_t rb_sid_q;
  logic rb_slot_q;
  gen_t rb_gen_q;
  logic rb_aes256_q;
  ks_block_t rb_first_q;
  ks_block_t rb_last_q;
  block_t rb_base;
  ks_block_t rb_block;
  logic rb_want;
  logic rb_issue;

  eng_state_e job_state;
  logic job_take;
  sid_t job_sid_q;
  gen_t job_gen_q;
  logic job_aes256_q;
  rec_t job_rec_q;
  block_t job_base;
  logic [31:0] job_ctr;
  job_blocks_t job_left;
  logic job_want;
  logic job_issue;
  logic job_turn;

  logic [CreditW-1:0] job_inflight;
  logic [CreditW-1:0] fifo_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  logic fifo_full;
  logic rec_fifo_empty;
  logic [$clog2(RecFifoDepth+1)-1:0] rec_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_credit;

  logic base_re;
  logic [SessW-1:0] base_rsid;
  block_t base_rdata;

  logic issue_valid;
  block_t issue_block;
  blk_tag_t issue_tag;

  logic [BlockW:0] fifo_out;
  logic rec_fifo_full;
  rec_t rec_fifo_head;
  logic rec_fifo_pop;

  function automatic block_t byte_swap(input block_t value);
    block_t swapped;
    for (int i = 0; i < 16; i++) begin
      swapped[8*i+:8] = value[127-8*i-:8];
    end
    return swapped;
  endfunction

  // Nonce base per session: iv || 0 xor round key 0
  assign base_re   = (rb_valid && rb_ready) || job_take;
  assign base_rsid = (rb_valid && rb_ready) ? SessW'(rb_sid) : SessW'(job.sid);

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(BlockW)
  ) u_base (
      .clk(clk),
      .we(base_we),
      .waddr(base_wsid),
      .wdata(base_wdata),
      .re(base_re),
      .raddr(base_rsid),
      .rdata(base_rdata)
  );

  // Rebuild engine: J0 and the counter blocks of one record slot up to the
  // session's last block, or only the blocks past the slot's old last block
  assign rb_ready = (rb_state == ENG_IDLE) && !rec_fifo_full;
  assign rb_want  = (rb_state == ENG_RUN);

  always_ff @(posedge clk) begin
    if (rst) begin
      rb_state <= ENG_IDLE;
    end else begin
      case (rb_state)
        ENG_IDLE: begin
          if (rb_valid && rb_ready) begin
            rb_state <= ENG_READ;
          end
        end
        ENG_READ: rb_state <= ENG_RUN;
        ENG_RUN: begin
          if (rb_issue && rb_block == rb_last_q) begin
            rb_state <= ENG_IDLE;
          end
        end
        default:  rb_state <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rb_valid && rb_ready) begin
      rb_sid_q <= rb_sid;
      rb_slot_q <= rb_slot;
      rb_gen_q <= sess_gen[SessW'(rb_sid)];
      rb_aes256_q <= sess_aes256[SessW'(rb_sid)];
      rb_first_q <= rb_first;
      rb_last_q <= rb_last;
    end
    if (rb_state == ENG_READ) begin
      rb_base  <= base_rdata ^ {32'h0, rb_rec, 32'h0};
      rb_block <= rb_first_q;
    end else if (rb_issue) begin
      rb_block <= rb_block + 1'b1;
    end
  end

  // Keep the record number of each rebuild in flight, in issue order
  mz_fifo #(
      .Width(RecW),
      .Depth(RecFifoDepth)
  ) u_rec_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (rb_state == ENG_READ),
      .wdata(rb_rec),
      .pop  (rec_fifo_pop),
      .rdata(rec_fifo_head),
      .empty(rec_fifo_empty),
      .full (rec_fifo_full),
      .count(rec_fifo_count)
  );

  // Host-send job engine
  assign job_take   = job.valid && job.ready;
  assign job.ready  = (job_state == ENG_IDLE) && !(rb_valid && rb_ready);
  assign job_credit = (job_inflight + fifo_level) < CreditW'(JobFifoDepth);
  assign job_want   = (job_state == ENG_RUN) && job_credit;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_state <= ENG_IDLE;
    end else begin
      case (job_state)
        ENG_IDLE: begin
          if (job_take) begin
            job_state <= ENG_READ;
          end
        end
        ENG_READ: job_state <= ENG_RUN;
        ENG_RUN: begin
          if (job_issue && job_left == job_blocks_t'(1)) begin
            job_state <= ENG_IDLE;
          end
        end
        default:  job_state <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_sid_q <= job.sid;
      job_gen_q <= sess_gen[SessW'(job.sid)];
      job_aes256_q <= sess_aes256[SessW'(job.sid)];
      job_rec_q <= job.rec;
      job_ctr <= job.ctr;
      job_left <= job.blocks;
    end else if (job_issue) begin
      job_ctr  <= job_ctr + 32'd1;
      job_left <= job_left - 1'b1;
    end
    if (job_state == ENG_READ) begin
      job_base <= base_rdata ^ {32'h0, job_rec_q, 32'h0};
    end
  end

  // Pick the block of this cycle, rebuilds and jobs alternating
  always_comb begin
    hash_ready = 1'b1;
    rb_issue   = 1'b0;
    job_issue  = 1'b0;
    if (hash_valid) begin
      rb_issue = 1'b0;
    end else if (rb_want && (!job_want || !job_turn)) begin
      rb_issue = 1'b1;
    end else if (job_want) begin
      job_issue = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      job_turn <= 1'b0;
    end else if (rb_issue) begin
      job_turn <= 1'b1;
    end else if (job_issue) begin
      job_turn <= 1'b0;
    end
  end

  // Form the whitened counter block
  always_comb begin
    issue_block = hash_block;
    issue_tag   = hash_tag;
    if (rb_issue) begin
      issue_block = rb_base ^ {96'h0, 32'(rb_block) + 32'd1};
      issue_tag = '0;
      issue_tag.kind = BLK_REBUILD;
      issue_tag.sid = rb_sid_q;
      issue_tag.gen = rb_gen_q;
      issue_tag.aes256 = rb_aes256_q;
      issue_tag.slot = rb_slot_q;
      issue_tag.block = rb_block;
      issue_tag.last = (rb_block == rb_last_q);
    end else if (job_issue) begin
      issue_block = job_base ^ {96'h0, job_ctr};
      issue_tag = '0;
      issue_tag.kind = BLK_JOB;
      issue_tag.sid = job_sid_q;
      issue_tag.gen = job_gen_q;
      issue_tag.aes256 = job_aes256_q;
      issue_tag.last = (job_left == job_blocks_t'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= hash_valid || rb_issue || job_issue;
    end
  end

  always_ff @(posedge clk) begin
    pipe_state <= issue_block;
    pipe_tag   <= issue_tag;
  end

  assign pipe_valid = issue_valid;

  // Count host-send blocks in the pipeline
  always_ff @(posedge clk) begin
    if (rst) begin
      job_inflight <= '0;
    end else begin
      job_inflight <= job_inflight + CreditW'(job_issue)
          - CreditW'(out_valid && out_tag.kind == BLK_JOB);
    end
  end

  // Route the pipeline output
  assign hash_done = out_valid && out_tag.kind == BLK_HASH_KEY;
  assign hash_result = out_state;

  assign wr_valid = out_valid && out_tag.kind == BLK_REBUILD;
  assign wr_tag = out_tag;
  assign wr_data = byte_swap(out_state);
  assign wr_rec = rec_fifo_head;
  assign rec_fifo_pop = wr_valid && out_tag.last;

  mz_fifo_ram #(
      .Width(BlockW + 1),
      .Depth(JobFifoDepth)
  ) u_job_fifo (
      .clk(clk),
      .rst(rst),
      .push(out_valid && out_tag.kind == BLK_JOB),
      .wdata({out_tag.last, byte_swap(out_state)}),
      .full(fifo_full),
      .out_valid(job.data_valid),
      .out_ready(job.data_ready),
      .out_data(fifo_out),
      .level(fifo_level)
  );

  assign job.data = fifo_out[BlockW-1:0];
  assign job.data_last = fifo_out[BlockW];
endmodule
