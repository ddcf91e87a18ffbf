// AES forward S-box, decode-and-multiplex table

// The table realization with 2x2 cells of "Performance Assessment of an
// Efficient Search and Realization Technique of the S-Box in the AES
// Cryptosystem", section "A S-Box Realization Technique using 2x2 Cells": the
// two upper bits select a group, the next two a row and the next two a column
// through 2-4 decoders, and the two lower bits pick one of the four bytes of
// the selected cell with a 4-1 multiplexer. The table is the paper's Figure 4,
// one row of the figure per constant, column 0 leftmost.
module mz_aes_sbox_table (
    input  logic [7:0] in,
    output logic [7:0] out
);
  localparam int unsigned Cells = 64;

  localparam logic [15:0][127:0] Figure = {
    128'h8ca1890dbfe6426841992d0fb054bb16,  // f
    128'he1f8981169d98e949b1e87e9ce5528df,  // e
    128'h703eb5664803f60e613557b986c11d9e,  // d
    128'hba78252e1ca6b4c6e8dd741f4bbd8b8a,  // c
    128'he7c8376d8dd54ea96c56f4ea657aae08,  // b
    128'he0323a0a4906245cc2d3ac629195e479,  // a
    128'h60814fdc222a908846eeb814de5e0bdb,  // 9
    128'hcd0c13ec5f974417c4a77e3d645d1973,  // 8
    128'h51a3408f929d38f5bcb6da2110fff3d2,  // 7
    128'hd0efaafb434d338545f9027f503c9fa8,  // 6
    128'h53d100ed20fcb15b6acbbe394a4c58cf,  // 5
    128'h09832c1a1b6e5aa0523bd6b329e32f84,  // 4
    128'h04c723c31896059a071280e2eb27b275,  // 3
    128'hb7fd9326363ff7cc34a5e5f171d83115,  // 2
    128'hca82c97dfa5947f0add4a2af9ca472c0,  // 1
    128'h637c777bf26b6fc53001672bfed7ab76  // 0
  };

  logic [ 3:0] group_sel;
  logic [ 3:0] row_sel;
  logic [ 3:0] col_sel;
  logic [31:0] cell_bytes;

  // Decode group, row and column
  always_comb begin
    group_sel = 4'b0001 << in[7:6];
    row_sel   = 4'b0001 << in[5:4];
    col_sel   = 4'b0001 << in[3:2];
  end

  // Select the cell at the intersection
  always_comb begin
    cell_bytes = '0;
    for (int index = 0; index < Cells; index++) begin
      if (group_sel[index/16] && row_sel[(index/4)%4] && col_sel[index%4]) begin
        cell_bytes = cell_bytes | Figure[index/4][127-32*(index%4)-:32];
      end
    end
  end

  // Pick the byte within the cell
  always_comb begin
    case (in[1:0])
      2'd0: out = cell_bytes[31:24];
      2'd1: out = cell_bytes[23:16];
      2'd2: out = cell_bytes[15:8];
      default: out = cell_bytes[7:0];
    endcase
  end
endmodule
