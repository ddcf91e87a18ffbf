// Spot checks of the reference table

// Entries known from FIPS-197 (Figure 7 and the cipher example of Appendix B)
// and the worked example of the figure's paper, S(b9) = 56.
module mz_sbox_figure_chk;
  localparam int unsigned Checks = 8;
  localparam logic [Checks-1:0][7:0] Inputs = {
    8'hb9, 8'h00, 8'h01, 8'h53, 8'h19, 8'h3d, 8'hff, 8'hc1
  };
  localparam logic [Checks-1:0][7:0] Expected = {
    8'h56, 8'h63, 8'h7c, 8'hed, 8'hd4, 8'h27, 8'h16, 8'h78
  };

  logic [Checks-1:0][7:0] looked_up;

  for (genvar i = 0; i < Checks; i++) begin : g_check
    mz_sbox_figure u_table (
        .in (Inputs[i]),
        .out(looked_up[i])
    );

    always_comb begin
      assert (looked_up[i] == Expected[i]);
    end
  end
endmodule
