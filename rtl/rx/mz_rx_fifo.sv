// Receive FIFO holding frames until their checksums are known

module mz_rx_fifo
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // Registered MAC beats
    input logic beat_valid,
    input logic beat_first,
    input logic beat_last,
    input logic [MacDataW-1:0] beat_data,

    // Frame written, the cycle after its last beat
    output logic done_valid,
    output logic done_stored,
    output logic [RxCountW-1:0] done_entries,

    // Reader side
    input logic rd_en,
    input logic [RxPtrW-1:0] rd_addr,
    output logic [RxEntryW-1:0] rd_data,
    input logic release_valid,
    input logic [RxCountW-1:0] release_entries,
    input logic desc_pop
);
  // Pointers with a wrap bit
  logic [RxCountW-1:0] write_ptr;
  logic [RxCountW-1:0] free_ptr;
  logic [RxCountW-1:0] frame_start;
  logic [RxCountW-1:0] used;
  logic fifo_full;

  assign used = write_ptr - free_ptr;
  assign fifo_full = (used == RxCountW'(RxFifoDepth));

  // Descriptor places held by frames being written or waiting
  logic [RxDescCountW-1:0] desc_held;
  logic desc_free;

  assign desc_free = (desc_held != RxDescCountW'(RxDescDepth));

  // Pair beats into entries
  logic odd_beat;
  logic storing;
  logic overflow;
  logic [MacDataW-1:0] low_half;
  logic entry_due;
  logic store_now;
  logic write_entry;
  logic lost_now;
  logic [RxEntryW-1:0] entry;

  assign store_now = beat_first ? desc_free : (storing && !overflow);
  assign entry_due = beat_valid && ((beat_first ? 1'b0 : odd_beat) || beat_last);
  assign write_entry = entry_due && store_now && !fifo_full;
  assign lost_now = entry_due && store_now && fifo_full;
  assign entry = (beat_first || !odd_beat) ? {{MacDataW{1'b0}}, beat_data} : {beat_data, low_half};

  // Register each write before the RAM. The write pointer then drives the
  // macro pins through a copy of its own, off the full check. The reader
  // starts on a frame only after its descriptor, many cycles later.
  logic ram_write;
  logic [RxPtrW-1:0] ram_waddr;
  logic [RxEntryW-1:0] ram_wdata;

  always_ff @(posedge clk) begin
    if (rst) begin
      ram_write <= 1'b0;
    end else begin
      ram_write <= write_entry;
    end
  end

  // Load the address and data in every cycle, because only ram_write
  // starts a write and the full check would reach every data flop
  always_ff @(posedge clk) begin
    ram_waddr <= write_ptr[RxPtrW-1:0];
    ram_wdata <= entry;
  end

  mz_ram_1r1w #(
      .Depth(RxFifoDepth),
      .Width(RxEntryW)
  ) u_ram (
      .clk(clk),
      .we(ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re(rd_en),
      .raddr(rd_addr),
      .rdata(rd_data)
  );

  always_ff @(posedge clk) begin
    if (beat_valid && (beat_first || !odd_beat)) begin
      low_half <= beat_data;
    end
  end

  // Track the frame being written
  logic keep_frame;

  assign keep_frame = store_now && !lost_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      frame_start <= '0;
      odd_beat <= 1'b0;
      storing <= 1'b0;
      overflow <= 1'b0;
    end else if (beat_valid) begin
      odd_beat <= beat_first ? 1'b1 : !odd_beat;
      if (beat_first) begin
        frame_start <= write_ptr;
        storing <= desc_free;
        overflow <= 1'b0;
      end else if (lost_now) begin
        overflow <= 1'b1;
      end
      if (beat_last && !keep_frame) begin
        write_ptr <= beat_first ? write_ptr : frame_start;
      end else if (write_entry) begin
        write_ptr <= write_ptr + 1'b1;
      end
    end
  end

  // Hold a descriptor place from the first beat until the reader takes it
  logic desc_take;
  logic desc_give;

  assign desc_take = beat_valid && beat_first && desc_free;
  assign desc_give = beat_valid && beat_last && (beat_first ? desc_free : storing) && !keep_frame;

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_held <= '0;
    end else begin
      desc_held <= desc_held + RxDescCountW'(desc_take) - RxDescCountW'(desc_give)
          - RxDescCountW'(desc_pop);
    end
  end

  // Count the entries of the frame being written
  logic [RxCountW-1:0] frame_entries;
  logic [RxCountW-1:0] entries_now;

  assign entries_now = (beat_first ? '0 : frame_entries) + RxCountW'(write_entry);

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      frame_entries <= entries_now;
    end
  end

  // Report the frame
  always_ff @(posedge clk) begin
    if (rst) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= beat_valid && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_last) begin
      done_stored  <= keep_frame;
      done_entries <= entries_now;
    end
  end

  // Free the entries of frames the reader has finished
  always_ff @(posedge clk) begin
    if (rst) begin
      free_ptr <= '0;
    end else if (release_valid) begin
      free_ptr <= free_ptr + release_entries;
    end
  end
endmodule
