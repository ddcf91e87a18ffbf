// One-read one-write RAM tiled over ASAP7 register-file macros

module mz_ram_1r1w_macro #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 64,
    parameter  bit          InputRegs = 1'b0,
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
  localparam int unsigned TileW = 64;
  localparam int unsigned TileD = 128;
  localparam int unsigned TileAddrW = 7;
  localparam int unsigned Cols = (Width + TileW - 1) / TileW;
  localparam int unsigned Rows = (Depth + TileD - 1) / TileD;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Cols*TileW-1:0] wdata_wide;
  logic [Cols*TileW-1:0] rdata_wide;

  assign wdata_wide = {{(Cols * TileW - Width) {1'b0}}, wdata};

  for (genvar c = 0; c < Cols; c++) begin : g_col
    logic col_we;
    logic [AddrW-1:0] col_waddr;
    logic [TileW-1:0] col_wdata;
    logic col_re;
    logic [AddrW-1:0] col_raddr;
    logic [RowSelW-1:0] wrow;
    logic [RowSelW-1:0] rrow;
    logic [RowSelW-1:0] rrow_q;
    logic [Rows-1:0][TileW-1:0] row_rdata;

    // Give every column its own copy of the controls. The keep attribute
    // stops synthesis from merging the copies back into one register, whose
    // net would then reach every macro of the array.
    if (InputRegs) begin : g_regs
      (* keep *) logic reg_we;
      (* keep *) logic [AddrW-1:0] reg_waddr;
      (* keep *) logic reg_re;
      (* keep *) logic [AddrW-1:0] reg_raddr;
      logic [TileW-1:0] reg_wdata;

      always_ff @(posedge clk) begin
        reg_we <= we;
        reg_waddr <= waddr;
        reg_wdata <= wdata_wide[c*TileW+:TileW];
        reg_re <= re;
        reg_raddr <= raddr;
      end

      assign col_we = reg_we;
      assign col_waddr = reg_waddr;
      assign col_wdata = reg_wdata;
      assign col_re = reg_re;
      assign col_raddr = reg_raddr;
    end else begin : g_direct
      assign col_we = we;
      assign col_waddr = waddr;
      assign col_wdata = wdata_wide[c*TileW+:TileW];
      assign col_re = re;
      assign col_raddr = raddr;
    end

    if (Rows > 1) begin : g_row_sel
      assign wrow = RowSelW'(col_waddr >> TileAddrW);
      assign rrow = RowSelW'(col_raddr >> TileAddrW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // Register the read row for the output mux
    always_ff @(posedge clk) begin
      if (col_re) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      fakeregfile_128x64 u_rf (
          .wclk(clk),
          .wen_in(col_we && (wrow == RowSelW'(r))),
          .waddr_in(TileAddrW'(col_waddr)),
          .wdata_in(col_wdata),
          .wmask_in({TileW{1'b1}}),
          .rclk(clk),
          .ren_in(col_re && (rrow == RowSelW'(r))),
          .raddr_in(TileAddrW'(col_raddr)),
          .rdata_out(row_rdata[r])
      );
    end

    if (Rows > 1) begin : g_row_mux
      assign rdata_wide[c*TileW+:TileW] = row_rdata[rrow_q];
    end else begin : g_row_only
      assign rdata_wide[c*TileW+:TileW] = row_rdata[0];
    end
  end

  assign rdata = rdata_wide[Width-1:0];
endmodule
