// Single-port RAM wrapper

// Read data appears one cycle after an enabled access. A write returns the
// old contents on rdata, as the macros do.
module mz_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);
  import mz_pkg::*;

  localparam int unsigned Bits = Depth * Width;

  if (Bits <= RamBitsInFlops) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end
  end else begin : g_macro
    mz_ram_sp_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_macro (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end
endmodule
