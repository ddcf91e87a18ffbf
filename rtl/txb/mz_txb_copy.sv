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
    input logic first,
    input logic last,
    input logic [MacDataW/8-1:0] keep,
    input logic [3:0] beat_bytes,
    input logic [MacDataW-1:0] data,
    input sid_t sid,
    input seq_t seq,
    input logic [15:0] len,
    output logic full,

    // Bytes pushed and not yet taken by the ring writer
    output logic [RoomW-1:0] inflight,
    output logic [15:0] room_bulk,
    output logic room_fire,

    mz_ring_wr_if.src ring_wr
);
  localparam int unsigned Lanes = MacDataW / 8;
  localparam int unsigned CopyW = 1 + 1 + Lanes + MacDataW + SidW + SeqW + 16;

  logic empty;
  logic accept;
  logic [CopyW-1:0] head;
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

  // Count bytes on their way to the ring writer. Every count with and without
  // this cycle's beat and the head's bytes is formed whole, and the push and
  // the writer's ready pick one at the end, because both settle late.
  (* keep *)logic [RoomW-1:0] with_beat;
  (* keep *)logic [RoomW-1:0] with_beat_less;
  (* keep *)logic [RoomW-1:0] less_head;

  assign accept_bytes = 4'($countones(ring_wr.keep));
  assign with_beat = inflight + RoomW'(beat_bytes);
  assign with_beat_less = with_beat - RoomW'(accept_bytes);
  assign less_head = inflight - RoomW'(accept_bytes);

  always_ff @(posedge clk) begin
    if (rst) begin
      inflight <= '0;
    end else if (push) begin
      inflight <= accept ? with_beat_less : with_beat;
    end else if (accept) begin
      inflight <= less_head;
    end
  end
endmodule
