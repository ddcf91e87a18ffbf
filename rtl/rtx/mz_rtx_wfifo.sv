// Ring write FIFO with the fire reserve

module mz_rtx_wfifo
  import mz_pkg::*;
#(
    parameter int unsigned Beats = 512,
    // Room kept for one maximum fire payload, in 8-byte beats
    parameter int unsigned FireReserveBeats = (MaxFirePayload + 7) / 8 + 1
) (
    input logic clk,
    input logic rst,

    mz_ring_wr_if.dst ring_wr,

    // Beats toward the packer
    output logic beat_valid,
    input logic beat_ready,
    output logic [MacDataW-1:0] beat_data,
    output logic [3:0] beat_nbytes,
    output logic beat_first,
    output logic beat_last,
    output logic [3:0] beat_off,

    // Segment heads toward the burst planner
    output logic hdr_valid,
    input logic hdr_ready,
    output sid_t hdr_sid,
    output seq_t hdr_seq,
    output logic [15:0] hdr_len
);
  localparam int unsigned EntryW = MacDataW + 4 + 1 + 1 + 4;
  localparam int unsigned LevelW = $clog2(Beats + 3);
  localparam int unsigned HdrDepth = 16;
  localparam int unsigned HdrW = SidW + SeqW + 16;
  // Two beats of margin cover the registered room seen by the frame builder
  localparam int unsigned MarginBeats = 2;

  if (Beats * 8 >= 65536) begin : g_size_check
    $error("mz_rtx_wfifo: room does not fit 16 bits");
  end

  logic [EntryW-1:0] in_entry;
  logic [EntryW-1:0] out_entry;
  logic fifo_full;
  logic [LevelW-1:0] level;
  logic [3:0] in_nbytes;
  logic push;

  logic hdr_full;
  logic hdr_empty;
  logic [HdrW-1:0] hdr_rdata;
  logic [$clog2(HdrDepth+1)-1:0] hdr_count;

  logic [LevelW:0] free_beats;
  logic [LevelW:0] bulk_beats;

  // Count the bytes of each beat from tkeep, which is contiguous from lane 0
  always_comb begin
    in_nbytes = 4'd0;
    for (int i = 0; i < MacDataW / 8; i++) begin
      if (ring_wr.keep[i]) begin
        in_nbytes = 4'(i + 1);
      end
    end
  end

  assign push = ring_wr.valid && ring_wr.ready;
  assign ring_wr.ready = !fifo_full && !(ring_wr.first && hdr_full);
  assign in_entry = {ring_wr.data, in_nbytes, ring_wr.first, ring_wr.last, ring_wr.seq[3:0]};

  mz_fifo_ram #(
      .Width(EntryW),
      .Depth(Beats)
  ) u_beats (
      .clk(clk),
      .rst(rst),
      .push(push),
      .wdata(in_entry),
      .full(fifo_full),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(out_entry),
      .level(level)
  );

  assign {beat_data, beat_nbytes, beat_first, beat_last, beat_off} = out_entry;

  mz_fifo #(
      .Width(HdrW),
      .Depth(HdrDepth)
  ) u_hdr (
      .clk  (clk),
      .rst  (rst),
      .push (push && ring_wr.first),
      .wdata({ring_wr.sid, ring_wr.seq, ring_wr.len}),
      .pop  (hdr_valid && hdr_ready),
      .rdata(hdr_rdata),
      .empty(hdr_empty),
      .full (hdr_full),
      .count(hdr_count)
  );

  assign hdr_valid = !hdr_empty;
  assign {hdr_sid, hdr_seq, hdr_len} = hdr_rdata;

  // Report room in bytes, registered
  assign free_beats = (LevelW + 1)'(Beats) - (LevelW + 1)'(level);
  assign bulk_beats = (free_beats > (LevelW + 1)'(FireReserveBeats + MarginBeats)) ?
      free_beats - (LevelW + 1)'(FireReserveBeats + MarginBeats) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      ring_wr.room_bulk <= 16'd0;
      ring_wr.room_fire <= 1'b0;
    end else begin
      // Keep a segment head free for a fire as well
      if (hdr_count >= 5'(HdrDepth - 3)) begin
        ring_wr.room_bulk <= 16'd0;
      end else begin
        ring_wr.room_bulk <= 16'(bulk_beats) << 3;
      end
      ring_wr.room_fire <= (free_beats >= (LevelW + 1)'(FireReserveBeats + MarginBeats)) &&
          (hdr_count < 5'(HdrDepth - 1));
    end
  end
endmodule
