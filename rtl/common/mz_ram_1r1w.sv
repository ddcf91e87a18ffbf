// One-read one-write RAM wrapper

// Read data appears one cycle after re. A read of the address written in the
// same cycle returns the old contents.
module mz_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic we,
    input logic [AddrW-1:0] waddr,
    input logic [Width-1:0] wdata,
    input logic re,
    input logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);
  import mz_pkg::*;

  localparam int unsigned Bits = Depth * Width;

  if (Bits <= RamBitsInFlops) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end else begin : g_macro
    mz_ram_1r1w_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_macro (
        .clk(clk),
        .we(we),
        .waddr(waddr),
        .wdata(wdata),
        .re(re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end
endmodule
