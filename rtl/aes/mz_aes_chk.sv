// AES unit checker

module mz_aes_chk
  import mz_pkg::*;
  import mz_aes_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic key_valid,
    input logic key_ready,
    input logic key_done,

    input logic job_valid,
    input logic job_ready,
    input logic [JobBlocksW-1:0] job_blocks,
    input logic job_data_valid,
    input logic job_data_ready,
    input logic [BlockW:0] job_data,

    input logic fire_req,
    input logic fire_gnt,
    input logic give,
    input logic give_hold,
    input logic [KsSlots-1:0] give_slot_hold,

    input logic job_fifo_push,
    input logic job_fifo_full,
    input logic rec_fifo_pop,
    input logic rec_fifo_empty,
    input logic out_valid,
    input logic [1:0] out_kind,
    input logic hash_waiting
);
  localparam int unsigned JobMaxBlocks = 1025;

  logic [1:0] installs_open;

  // Keystream blocks to the frame builder hold until taken
  mz_hs_chk #(
      .Width(BlockW + 1),
      .Name ("mz_aes ks_job data")
  ) u_job_data_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(job_data_valid),
      .ready(job_data_ready),
      .data (job_data)
  );

  // The fire port is never refused
  a_fire_granted :
  assert property (@(posedge clk) disable iff (rst) fire_req |-> fire_gnt)
  else $error("mz_aes: fire read refused");

  // A job asks for at least one block and at most one record
  a_job_blocks :
  assert property (@(posedge clk) disable iff (rst)
      job_valid && job_ready |-> job_blocks != '0 && job_blocks <= JobBlocksW'(JobMaxBlocks))
  else $error("mz_aes: keystream job of %0d blocks", job_blocks);

  // Credits keep the job FIFO from overflowing
  a_job_fifo_room :
  assert property (@(posedge clk) disable iff (rst) job_fifo_push |-> !job_fifo_full)
  else $error("mz_aes: job FIFO overflow");

  // Every rebuild leaving the pipeline has its record number queued
  a_rec_fifo :
  assert property (@(posedge clk) disable iff (rst) rec_fifo_pop |-> !rec_fifo_empty)
  else $error("mz_aes: rebuild without a record number");

  // A held rebuild is released before the session's next hold
  a_one_hold :
  assert property (@(posedge clk) disable iff (rst) give && give_hold |-> give_slot_hold == '0)
  else $error("mz_aes: second keystream hold on one session");

  // A hash key block leaves only while an install waits for it
  a_hash_expected :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_kind == BLK_HASH_KEY |-> hash_waiting)
  else $error("mz_aes: unexpected hash key block");

  // One key-ready for each accepted install
  always_ff @(posedge clk) begin
    if (rst) begin
      installs_open <= '0;
    end else begin
      installs_open <= installs_open + 2'(key_valid && key_ready) - 2'(key_done);
    end
  end

  a_install_done :
  assert property (@(posedge clk) disable iff (rst) key_done |-> installs_open != '0)
  else $error("mz_aes: key ready without an install");

  a_install_single :
  assert property (@(posedge clk) disable iff (rst) installs_open <= 2'd1)
  else $error("mz_aes: more than one install in flight");
endmodule

bind mz_aes mz_aes_chk u_mz_aes_chk (
    .clk(clk),
    .rst(rst),
    .key_valid(key.valid),
    .key_ready(key.ready),
    .key_done(key.done),
    .job_valid(ks_job.valid),
    .job_ready(ks_job.ready),
    .job_blocks(ks_job.blocks),
    .job_data_valid(ks_job.data_valid),
    .job_data_ready(ks_job.data_ready),
    .job_data({ks_job.data_last, ks_job.data}),
    .fire_req(ks_fire.req),
    .fire_gnt(ks_fire.gnt),
    .give(rec.give),
    .give_hold(rec.give_hold),
    .give_slot_hold({
      u_ksbuf.hold[{rec.give_sid[SessW-1:0], 1'b1}], u_ksbuf.hold[{rec.give_sid[SessW-1:0], 1'b0}]
    }),
    .job_fifo_push(u_sched.out_valid && u_sched.out_tag.kind == mz_aes_pkg::BLK_JOB),
    .job_fifo_full(u_sched.fifo_full),
    .rec_fifo_pop(u_sched.rec_fifo_pop),
    .rec_fifo_empty(u_sched.rec_fifo_empty),
    .out_valid(out_valid),
    .out_kind(out_tag.kind),
    .hash_waiting(u_keyexp.waiting)
);
