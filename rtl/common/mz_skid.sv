// Valid/ready register slice with a skid entry

module mz_skid #(
    parameter int unsigned Width = 32
) (
    input logic clk,
    input logic rst,
    input logic in_valid,
    output logic in_ready,
    input logic [Width-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [Width-1:0] out_data
);
  logic skid_valid;
  logic [Width-1:0] skid_data;

  assign in_ready = !skid_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      // Fill the output, spill into the skid entry when it stalls
      if (!out_valid || out_ready) begin
        out_valid  <= in_valid || skid_valid;
        skid_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!out_valid || out_ready) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    // Capture every accepted word, and keep the stalled output ready off this
    // enable. The entry is read only once skid_valid is set.
    if (in_valid && in_ready) begin
      skid_data <= in_data;
    end
  end
endmodule
