// SubBytes half-round stage, composite S-box

module mz_sbox_stage_composite (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic [127:0] in_state,
    output logic out_valid,
    output logic [127:0] out_state
);
  logic valid_q;
  logic [127:0] state_q;
  logic [127:0] substituted;

  // Register the state ahead of the S-boxes
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    state_q <= in_state;
  end

  for (genvar i = 0; i < 16; i++) begin : g_sbox
    mz_aes_sbox u_sbox (
        .in (state_q[8*i+:8]),
        .out(substituted[8*i+:8])
    );
  end

  // Register the substituted state
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    out_state <= substituted;
  end
endmodule
