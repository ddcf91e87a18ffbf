// Ring write packer: 64-bit payload beats into 128-bit DDR lines

// The first line of a segment starts at byte seq[3:0], which is the ring
// offset modulo 16 because every ring is aligned to at least 4 KiB.
module mz_rtx_wpack
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic beat_valid,
    output logic beat_ready,
    input logic [MacDataW-1:0] beat_data,
    input logic [3:0] beat_nbytes,
    input logic beat_first,
    input logic beat_last,
    input logic [3:0] beat_off,

    output logic line_valid,
    input logic line_ready,
    output logic [DdrDataW-1:0] line_data,
    output logic [DdrDataW/8-1:0] line_strb
);
  localparam int unsigned LineBytes = DdrDataW / 8;
  localparam int unsigned BeatBytes = MacDataW / 8;
  localparam int unsigned WinBytes = LineBytes + BeatBytes;
  localparam int unsigned LineW = DdrDataW + LineBytes;
  localparam int unsigned QueueDepth = 4;

  logic [LineBytes-1:0][7:0] acc;
  logic [LineBytes-1:0] acc_strb;
  logic [4:0] acc_pos;
  logic flush_pending;

  logic [WinBytes-1:0][7:0] win;
  logic [WinBytes-1:0] win_strb;
  logic [4:0] start_pos;
  logic [4:0] end_pos;
  logic line_full;
  logic take;

  logic push_line;
  logic [DdrDataW-1:0] push_data;
  logic [LineBytes-1:0] push_strb;
  logic q_empty;
  logic [$clog2(QueueDepth+1)-1:0] q_count;
  logic [LineW-1:0] q_rdata;

  assign beat_ready = !flush_pending && (q_count < 3'(QueueDepth - 1));
  assign take = beat_valid && beat_ready;

  assign start_pos = beat_first ? {1'b0, beat_off} : acc_pos;
  assign end_pos = start_pos + 5'(beat_nbytes);

  // Test for a full line on both starts and pick after, because the start
  // pick also steers every byte of the window
  assign line_full = beat_first ? (5'(beat_off) + 5'(beat_nbytes) >= 5'(LineBytes)) :
      (acc_pos + 5'(beat_nbytes) >= 5'(LineBytes));

  // Place the beat's bytes after those already held
  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      win[i] = (i < LineBytes && !beat_first) ? acc[i] : 8'h00;
      win_strb[i] = (i < LineBytes && !beat_first) ? acc_strb[i] : 1'b0;
    end
    for (int i = 0; i < WinBytes; i++) begin
      for (int b = 0; b < BeatBytes; b++) begin
        if (5'(i) == start_pos + 5'(b) && 4'(b) < beat_nbytes) begin
          win[i] = beat_data[8*b+:8];
          win_strb[i] = 1'b1;
        end
      end
    end
  end

  // Emit a line when it fills, at the end of a segment, or on a flush
  always_comb begin
    push_line = 1'b0;
    push_data = win[LineBytes-1:0];
    push_strb = win_strb[LineBytes-1:0];
    if (flush_pending) begin
      push_line = 1'b1;
      push_data = acc;
      push_strb = acc_strb;
    end else if (take && (line_full || beat_last)) begin
      push_line = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      acc_pos <= 5'd0;
      acc_strb <= '0;
      flush_pending <= 1'b0;
    end else if (flush_pending) begin
      flush_pending <= 1'b0;
      acc_strb <= '0;
      acc_pos <= 5'd0;
    end else if (take) begin
      if (line_full) begin
        acc_strb <= {{(LineBytes - BeatBytes) {1'b0}}, win_strb[WinBytes-1:LineBytes]};
        acc_pos <= end_pos - 5'(LineBytes);
        flush_pending <= beat_last && (end_pos > 5'(LineBytes));
      end else begin
        acc_strb <= beat_last ? '0 : win_strb[LineBytes-1:0];
        acc_pos  <= beat_last ? 5'd0 : end_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      if (line_full) begin
        acc <= {{(LineBytes - BeatBytes) {8'h00}}, win[WinBytes-1:LineBytes]};
      end else begin
        acc <= win[LineBytes-1:0];
      end
    end
  end

  mz_fifo #(
      .Width(LineW),
      .Depth(QueueDepth)
  ) u_lines (
      .clk  (clk),
      .rst  (rst),
      .push (push_line),
      .wdata({push_strb, push_data}),
      .pop  (line_valid && line_ready),
      .rdata(q_rdata),
      .empty(q_empty),
      .full (),
      .count(q_count)
  );

  assign line_valid = !q_empty;
  assign {line_strb, line_data} = q_rdata;
endmodule
