// Registered count of set bits

module mz_trig_count #(
    parameter  int unsigned Width  = 64,
    localparam int unsigned CountW = 8
) (
    input logic clk,
    input logic [Width-1:0] bits,
    output logic [CountW-1:0] count
);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (Width + GroupSize - 1) / GroupSize;
  localparam int unsigned Levels = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Leaves = 1 << Levels;

  logic [Levels:0][Leaves-1:0][CountW-1:0] level;

  // Count each group of eight, then add pairs level by level
  always_comb begin
    level = '0;
    for (int g = 0; g < Groups; g++) begin
      for (int b = 0; b < GroupSize; b++) begin
        if (g * GroupSize + b < Width) begin
          level[0][g] = level[0][g] + CountW'(bits[g*GroupSize+b]);
        end
      end
    end
    for (int l = 0; l < Levels; l++) begin
      for (int k = 0; k < (Leaves >> (l + 1)); k++) begin
        level[l+1][k] = level[l][2*k] + level[l][2*k+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    count <= level[Levels][0];
  end

endmodule
