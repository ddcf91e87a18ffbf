// Frame results and statistics

module mz_txb_done
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input ptp_t ptp_time,

    // Head frame at its last generated beat
    input logic gen_end,
    input logic gen_abort,

    // Head job dropped without a beat, and room to report it
    input logic drop,
    input logic drop_stale,
    output logic drop_room,
    input job_id_t frame_id,
    input job_kind_e frame_kind,
    input sid_t frame_sid,
    input seq_t frame_seq,
    input logic [15:0] frame_pay_len,
    input logic [15:0] frame_pay_sum,
    input ctr_mask_t frame_ctr_mask,
    input logic [47:0] frame_tod,

    // Beats taken by the MAC
    input logic mac_accept,
    input logic mac_last,
    input logic out_first,
    input logic out_pass,
    input job_id_t out_id,

    mz_frame_done_if.src frame_done,
    mz_stat_if.src stat
);
  localparam int unsigned DoneW = 2 + JobIdW + 3 + SidW + 1 + SeqW + 16 + 16 + AppCtrs + 48;

  logic [DoneW-1:0] head;
  logic pop;
  ptp_t first_time;
  job_kind_e kind;
  logic silent;
  logic empty;
  logic full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold each result until its last beat leaves
  mz_fifo #(
      .Width(DoneW),
      .Depth(2)
  ) u_fifo (
      .clk(clk),
      .rst(rst),
      .push(gen_end || drop),
      .wdata({
        drop,
        drop && drop_stale,
        frame_id,
        frame_kind,
        frame_sid,
        !(gen_abort || drop),
        frame_seq,
        frame_pay_len,
        frame_pay_sum,
        frame_ctr_mask,
        frame_tod
      }),
      .pop(pop),
      .rdata(head),
      .empty(empty),
      .full(full),
      .count(count)
  );

  // A dropped job has no last beat, so its result leaves once it is first in
  // line. The frames behind it cannot have reached their last beat by then.
  assign pop = (mac_accept && mac_last) || (!empty && silent);
  assign drop_room = !full;

  always_ff @(posedge clk) begin
    if (mac_accept && out_first) begin
      first_time <= ptp_time;
    end
  end

  assign frame_done.valid = pop;
  assign {silent, frame_done.stale, frame_done.id, kind, frame_done.sid, frame_done.committed, frame_done.seq,
          frame_done.pay_len, frame_done.pay_sum, frame_done.ctr_mask, frame_done.tod_bcd} = head;
  assign frame_done.kind = kind;
  assign frame_done.time_first_beat = out_first ? ptp_time : first_time;
  assign frame_done.pass_valid = mac_accept && out_pass;
  assign frame_done.pass_id = out_id;

  // Count frames sent whole and aborted
  always_comb begin
    stat.inc = '0;
    stat.inc[4'(STAT_TX_FRAMES)] = frame_done.valid && frame_done.committed;
    stat.inc[4'(STAT_TX_ABORTS)] = frame_done.valid && !frame_done.committed && !silent;
  end

  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop   = 1'b0;
endmodule
