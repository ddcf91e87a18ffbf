// Synchronous FIFO in RAM with a show-ahead output

module mz_fifo_ram #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Depth  = 512,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 3)
) (
    input logic clk,
    input logic rst,

    input logic push,
    input logic [Width-1:0] wdata,
    output logic full,

    output logic out_valid,
    input logic out_ready,
    output logic [Width-1:0] out_data,

    // Entries held, in RAM and in the output buffer
    output logic [CountW-1:0] level
);
  logic [PtrW-1:0] wptr;
  logic [PtrW-1:0] rptr;
  logic [CountW-1:0] ram_count;
  logic rd_pending;
  logic [1:0] buf_count;
  logic [1:0] occ_after_pop;
  logic [Width-1:0] buf0;
  logic [Width-1:0] buf1;
  logic [Width-1:0] ram_rdata;
  logic pop;
  logic issue;

  assign full = (ram_count == CountW'(Depth));
  assign out_valid = (buf_count != 2'd0);
  assign out_data = buf0;
  assign pop = out_valid && out_ready;
  assign occ_after_pop = buf_count - 2'(pop);
  assign issue = (ram_count != '0) && ((occ_after_pop + 2'(rd_pending)) < 2'd2);
  assign level = ram_count + CountW'(rd_pending) + CountW'(buf_count);

  mz_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk(clk),
      .we(push && !full),
      .waddr(wptr),
      .wdata(wdata),
      .re(issue),
      .raddr(rptr),
      .rdata(ram_rdata)
  );

  // Track pointers and occupancy
  always_ff @(posedge clk) begin
    if (rst) begin
      wptr <= '0;
      rptr <= '0;
      ram_count <= '0;
      rd_pending <= 1'b0;
      buf_count <= 2'd0;
    end else begin
      if (push && !full) begin
        wptr <= (wptr == PtrW'(Depth - 1)) ? '0 : wptr + 1'b1;
      end
      if (issue) begin
        rptr <= (rptr == PtrW'(Depth - 1)) ? '0 : rptr + 1'b1;
      end
      ram_count  <= ram_count + CountW'(push && !full) - CountW'(issue);
      rd_pending <= issue;
      buf_count  <= occ_after_pop + 2'(rd_pending);
    end
  end

  // Fill the output buffer in order
  always_ff @(posedge clk) begin
    if (pop && buf_count == 2'd2) begin
      buf0 <= buf1;
    end
    if (rd_pending) begin
      if (occ_after_pop == 2'd0) begin
        buf0 <= ram_rdata;
      end else begin
        buf1 <= ram_rdata;
      end
    end
  end
endmodule
