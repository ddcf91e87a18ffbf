// Synchronous FIFO in flops

// The head is visible on rdata while not empty (show-ahead).
module mz_fifo #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst,
    input logic push,
    input logic [Width-1:0] wdata,
    input logic pop,
    output logic [Width-1:0] rdata,
    output logic empty,
    output logic full,
    output logic [CountW-1:0] count
);
  logic [Width-1:0] mem  [Depth];
  logic [ PtrW-1:0] wptr;
  logic [ PtrW-1:0] rptr;

  assign empty = (count == '0);
  assign full  = (count == CountW'(Depth));
  assign rdata = mem[rptr];

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (rst) begin
      wptr  <= '0;
      rptr  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        wptr <= (wptr == PtrW'(Depth - 1)) ? '0 : wptr + 1'b1;
      end
      if (pop) begin
        rptr <= (rptr == PtrW'(Depth - 1)) ? '0 : rptr + 1'b1;
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wptr] <= wdata;
    end
  end
endmodule
