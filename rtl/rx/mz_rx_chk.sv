// Receive path checker

module mz_rx_chk
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,

    // Event stream
    input logic evt_valid,
    input logic evt_ready,
    input logic evt_last,
    input logic [EvtDataW-1:0] evt_data,
    input logic [EvtDataW/8-1:0] evt_keep,

    // Segment facts
    input logic ack_valid,
    input logic ack_una_valid,
    input logic ack_dup,
    input logic ack_in_order,
    input logic ack_out_of_order,
    input logic ack_rst,
    input logic ack_fin,

    // Internal bookkeeping
    input logic [RxCountW-1:0] fifo_used,
    input logic [RxDescCountW-1:0] desc_held,
    input logic [PendW-1:0] pending_beats,
    input logic sum_valid,
    input logic ts_valid,
    input logic decide_valid,
    input logic install_write,
    input logic held_we,
    input logic seg_we,
    input logic commit_held,
    input logic txcommit_valid,

    // Stopped sessions, and the session of each segment's facts
    input logic [CfgSessions-1:0] install_stop,
    input sid_t ack_sid
);
  // Handshake of the event stream
  mz_hs_chk #(
      .Width(EvtDataW + EvtDataW / 8 + 1),
      .Name ("rxevt")
  ) u_evt_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(evt_valid),
      .ready(evt_ready),
      .data ({evt_data, evt_keep, evt_last})
  );

  // Nothing leaves before initialization
  a_evt_after_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !evt_valid && !ack_valid)
  else $error("mz_rx: output before init_done");

  // Segment facts are consistent
  a_order_exclusive :
  assert property (@(posedge clk) disable iff (rst) ack_valid |-> !(ack_in_order && ack_out_of_order))
  else $error("mz_rx: segment both in order and out of order");

  a_rst_alone :
  assert property (@(posedge clk) disable iff (rst)
      ack_valid && ack_rst |-> !ack_una_valid && !ack_dup && !ack_in_order && !ack_out_of_order
      && !ack_fin)
  else $error("mz_rx: RST reported with other facts");

  a_dup_no_advance :
  assert property (@(posedge clk) disable iff (rst) ack_valid && ack_dup |-> !ack_una_valid)
  else $error("mz_rx: duplicate ACK that advances snd_una");

  // Storage never overruns
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) fifo_used <= RxCountW'(RxFifoDepth))
  else $error("mz_rx: receive FIFO overrun");

  a_desc_bound :
  assert property (@(posedge clk) disable iff (rst) desc_held <= RxDescCountW'(RxDescDepth))
  else $error("mz_rx: descriptor places overrun");

  a_pending_sane :
  assert property (@(posedge clk) disable iff (rst) !pending_beats[PendW-1])
  else $error("mz_rx: promised event beats out of range");

  // Checksum and option results line up with the decision stage
  a_sum_aligned :
  assert property (@(posedge clk) disable iff (rst) sum_valid == decide_valid)
  else $error("mz_rx: checksum verdict out of step");

  a_ts_aligned :
  assert property (@(posedge clk) disable iff (rst) ts_valid == decide_valid)
  else $error("mz_rx: option result out of step");

  // A deferred state write is never displaced by another
  a_state_write_kept :
  assert property (@(posedge clk) disable iff (rst) !(install_write && held_we && seg_we))
  else $error("mz_rx: session state write lost");

  a_commit_write_kept :
  assert property (@(posedge clk) disable iff (rst)
      !(install_write && commit_held && txcommit_valid))
  else $error("mz_rx: committed snd_nxt write lost");

  // Event framing: the head's len gives ceil(len / 16) data beats, and tlast falls
  // on the last of them. The beats field stops at 255, so it is checked apart.
  localparam int unsigned DataBeatsW = 13;

  logic in_event;
  logic [DataBeatsW-1:0] beats_left;
  logic [DataBeatsW-1:0] head_data_beats;
  logic [DataBeatsW:0] head_beats;

  assign head_data_beats = DataBeatsW'((17'(evt_data[47:32]) + 17'd15) >> 4);
  assign head_beats = (DataBeatsW + 1)'(head_data_beats) + 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_event   <= 1'b0;
      beats_left <= '0;
    end else if (evt_valid && evt_ready) begin
      if (!in_event) begin
        in_event   <= !evt_last;
        beats_left <= head_data_beats;
      end else begin
        in_event   <= !evt_last;
        beats_left <= beats_left - 1'b1;
      end
    end
  end

  a_event_length :
  assert property (@(posedge clk) disable iff (rst)
      evt_valid && in_event |-> beats_left != '0 && evt_last == (beats_left == DataBeatsW'(1)))
  else $error("mz_rx: event length differs from the len of its head");

  a_event_beats_field :
  assert property (@(posedge clk) disable iff (rst)
      evt_valid && !in_event |->
      evt_data[15:8] == ((head_beats > (DataBeatsW + 1)'(255)) ? 8'd255 : 8'(head_beats)))
  else $error("mz_rx: beats field of an event differs from its len");

  // A segment's facts leave two cycles after its session's stop is sampled
  logic [CfgSessions-1:0] stop_d1;
  logic [CfgSessions-1:0] stop_d2;

  always_ff @(posedge clk) begin
    stop_d1 <= install_stop;
    stop_d2 <= stop_d1;
  end

  a_no_delivery_when_stopped :
  assert property (@(posedge clk) disable iff (rst) ack_valid && ack_in_order |-> !stop_d2[$clog2(
      CfgSessions
  )'(ack_sid)])
  else $error("mz_rx: payload delivered for stopped session %0d", ack_sid);

  a_event_head_not_last :
  assert property (@(posedge clk) disable iff (rst) evt_valid && !in_event |-> !evt_last)
  else $error("mz_rx: event without payload");
endmodule

bind mz_rx mz_rx_chk u_mz_rx_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .evt_valid(rxevt.tvalid),
    .evt_ready(rxevt.tready),
    .evt_last(rxevt.tlast),
    .evt_data(rxevt.tdata),
    .evt_keep(rxevt.tkeep),
    .ack_valid(ackupd.valid),
    .ack_una_valid(ackupd.una_valid),
    .ack_dup(ackupd.dup_ack),
    .ack_in_order(ackupd.data_in_order),
    .ack_out_of_order(ackupd.out_of_order),
    .ack_rst(ackupd.rst),
    .ack_fin(ackupd.fin),
    .fifo_used(u_fifo.used),
    .desc_held(u_fifo.desc_held),
    .pending_beats(u_deliver.pending_beats),
    .sum_valid(u_csum.sum_valid),
    .ts_valid(u_opt.ts_valid),
    .decide_valid(u_ack.s3_valid),
    .install_write(u_ack.install_write),
    .held_we(u_ack.held_we),
    .seg_we(u_ack.seg_we),
    .commit_held(u_ack.commit_held),
    .txcommit_valid(txcommit.valid),
    .install_stop(install.stop),
    .ack_sid(ackupd.sid)
);
