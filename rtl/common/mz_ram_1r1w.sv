// One-read one-write RAM wrapper

// Read data appears one cycle after re. A read of the address written in the
// same cycle returns the old contents. With InputRegs every port is
// registered first, so a write lands and read data appears a cycle later.
// Arrays of up to FlopBits bits are built from registers.
module mz_ram_1r1w #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 32,
    parameter  bit          InputRegs = 1'b0,
    parameter  int unsigned FlopBits  = mz_pkg::RamBitsInFlops,
    localparam int unsigned AddrW     = (Depth > 1) ? $clog2(Depth) : 1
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

  if (Bits <= FlopBits) begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic mem_we;
    logic [AddrW-1:0] mem_waddr;
    logic [Width-1:0] mem_wdata;
    logic mem_re;
    logic [AddrW-1:0] mem_raddr;

    if (InputRegs) begin : g_regs
      always_ff @(posedge clk) begin
        mem_we <= we;
        mem_waddr <= waddr;
        mem_wdata <= wdata;
        mem_re <= re;
        mem_raddr <= raddr;
      end
    end else begin : g_direct
      assign mem_we = we;
      assign mem_waddr = waddr;
      assign mem_wdata = wdata;
      assign mem_re = re;
      assign mem_raddr = raddr;
    end

    always_ff @(posedge clk) begin
      if (mem_we) begin
        mem[mem_waddr] <= mem_wdata;
      end
      if (mem_re) begin
        rdata <= mem[mem_raddr];
      end
    end
  end else begin : g_macro
    mz_ram_1r1w_macro #(
        .Depth(Depth),
        .Width(Width),
        .InputRegs(InputRegs)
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
