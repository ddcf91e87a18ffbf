// Single-port RAM tiled over ASAP7 macros

module mz_ram_sp_macro #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);
  // Pick the tile shape by word width and depth
  localparam int unsigned TileW = (Width >= 192) ? 256 : (Width > 64) ? 128 : (Depth >= 1024) ? 39 : 64;
  localparam int unsigned TileD = (TileW == 256) ? ((Depth <= 64) ? 64 : 256) : (TileW == 39) ? 2048 : 256;
  localparam int unsigned TileAddrW = $clog2(TileD);
  localparam int unsigned Cols = (Width + TileW - 1) / TileW;
  localparam int unsigned Rows = (Depth + TileD - 1) / TileD;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Rows-1:0][Cols*TileW-1:0] row_rdata;
  logic [Cols*TileW-1:0] wdata_wide;
  logic [RowSelW-1:0] row_sel;
  logic [RowSelW-1:0] row_sel_q;
  logic [TileAddrW-1:0] tile_addr;

  assign wdata_wide = {{(Cols * TileW - Width) {1'b0}}, wdata};
  assign tile_addr  = TileAddrW'(addr);

  if (Rows > 1) begin : g_row_sel
    assign row_sel = RowSelW'(addr >> TileAddrW);
  end else begin : g_one_row
    assign row_sel = '0;
  end

  // Register the row select for the read mux
  always_ff @(posedge clk) begin
    if (en) begin
      row_sel_q <= row_sel;
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic tile_ce;
      logic [TileW-1:0] tile_rd;

      assign tile_ce = en && (row_sel == RowSelW'(r));
      assign row_rdata[r][c*TileW+:TileW] = tile_rd;

      if (TileW == 256 && TileD == 64) begin : g_64x256
        fakeram7_64x256 u_ram (
            .clk(clk),
            .ce_in(tile_ce),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_wide[c*TileW+:TileW]),
            .rd_out(tile_rd)
        );
      end else if (TileW == 256) begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk(clk),
            .ce_in(tile_ce),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_wide[c*TileW+:TileW]),
            .rd_out(tile_rd)
        );
      end else if (TileW == 128) begin : g_256x128
        fakeram_256x128 u_ram (
            .clk(clk),
            .ce_in(tile_ce),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_wide[c*TileW+:TileW]),
            .rd_out(tile_rd)
        );
      end else if (TileW == 39) begin : g_2048x39
        fakeram7_2048x39 u_ram (
            .clk(clk),
            .ce_in(tile_ce),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_wide[c*TileW+:TileW]),
            .rd_out(tile_rd)
        );
      end else begin : g_256x64
        fakeram_256x64 u_ram (
            .clk(clk),
            .ce_in(tile_ce),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_wide[c*TileW+:TileW]),
            .rd_out(tile_rd)
        );
      end
    end
  end

  if (Rows > 1) begin : g_row_mux
    assign rdata = row_rdata[row_sel_q][Width-1:0];
  end else begin : g_row_only
    assign rdata = row_rdata[0][Width-1:0];
  end
endmodule
