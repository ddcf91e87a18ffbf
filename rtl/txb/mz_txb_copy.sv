// Ring copy of sent payloads

module mz_txb_copy
  import mz_pkg::*;
#(
    parameter int unsigned RoomW = 17
) (
    input logic clk,
    input logic rst,

    // Payload beat of the head frame as it is sent
    input logic push,
    input logic push_ahead,
    input logic first,
    input logic last,
    input logic [MacDataW/8-1:0] keep,
    input logic [MacDataW-1:0] data,
    input sid_t sid,
    input seq_t seq,
    input logic [15:0] len,
    output logic full,

    // Bytes pushed and not yet taken by the ring writer, before and after this
    // cycle's push. The later count takes a beat held only by the MAC as pushed.
    output logic [RoomW-1:0] inflight,
    output logic [RoomW-1:0] pending,
    output logic [15:0] room_bulk,
    output logic room_fire,

    mz_ring_wr_if.src ring_wr
);
  localparam int unsigned Lanes = MacDataW / 8;
  localparam int unsigned CopyW = 1 + 1 + Lanes + MacDataW + SidW + SeqW + 16;

  logic empty;
  logic accept;
  logic [CopyW-1:0] head;
  logic [3:0] push_bytes;
  logic [3:0] accept_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  mz_fifo #(
      .Width(CopyW),
      .Depth(4)
  ) u_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (push),
      .wdata({first, last, keep, data, sid, seq, len}),
      .pop  (accept),
      .rdata(head),
      .empty(empty),
      .full (full),
      .count(count)
  );

  assign ring_wr.valid = !empty;
  assign {ring_wr.first, ring_wr.last, ring_wr.keep, ring_wr.data, ring_wr.sid, ring_wr.seq,
          ring_wr.len} = head;
  assign accept = ring_wr.valid && ring_wr.ready;
  assign room_bulk = ring_wr.room_bulk;
  assign room_fire = ring_wr.room_fire;

  // Count bytes on their way to the ring writer. The count less the head's
  // bytes is formed whole and the writer's ready picks it at the end, because
  // the ready settles late. The room count takes a beat held only by the MAC
  // as pushed, which keeps the MAC's ready off the room sums.
  logic [RoomW-1:0] pushed;
  (* keep *)logic [RoomW-1:0] pushed_less;

  assign push_bytes = push ? 4'($countones(keep)) : 4'd0;
  assign accept_bytes = 4'($countones(ring_wr.keep));
  assign pushed = inflight + RoomW'(push_bytes);
  assign pushed_less = pushed - RoomW'(accept_bytes);
  assign pending = inflight + (push_ahead ? RoomW'($countones(keep)) : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      inflight <= '0;
    end else begin
      inflight <= accept ? pushed_less : pushed;
    end
  end
endmodule
