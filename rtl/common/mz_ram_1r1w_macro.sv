// One-read one-write RAM tiled over ASAP7 register-file macros

module mz_ram_1r1w_macro #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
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
  localparam int unsigned TileW = 64;
  localparam int unsigned TileD = 128;
  localparam int unsigned TileAddrW = 7;
  localparam int unsigned Cols = (Width + TileW - 1) / TileW;
  localparam int unsigned Rows = (Depth + TileD - 1) / TileD;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Rows-1:0][Cols*TileW-1:0] row_rdata;
  logic [Cols*TileW-1:0] wdata_wide;
  logic [RowSelW-1:0] wrow;
  logic [RowSelW-1:0] rrow;
  logic [RowSelW-1:0] rrow_q;

  assign wdata_wide = {{(Cols * TileW - Width) {1'b0}}, wdata};

  if (Rows > 1) begin : g_row_sel
    assign wrow = RowSelW'(waddr >> TileAddrW);
    assign rrow = RowSelW'(raddr >> TileAddrW);
  end else begin : g_one_row
    assign wrow = '0;
    assign rrow = '0;
  end

  // Register the read row for the output mux
  always_ff @(posedge clk) begin
    if (re) begin
      rrow_q <= rrow;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      fakeregfile_128x64 u_rf (
          .wclk(clk),
          .wen_in(we && (wrow == RowSelW'(r))),
          .waddr_in(TileAddrW'(waddr)),
          .wdata_in(wdata_wide[c*TileW+:TileW]),
          .wmask_in({TileW{1'b1}}),
          .rclk(clk),
          .ren_in(re && (rrow == RowSelW'(r))),
          .raddr_in(TileAddrW'(raddr)),
          .rdata_out(row_rdata[r][c*TileW+:TileW])
      );
    end
  end

  if (Rows > 1) begin : g_row_mux
    assign rdata = row_rdata[rrow_q][Width-1:0];
  end else begin : g_row_only
    assign rdata = row_rdata[0][Width-1:0];
  end
endmodule
