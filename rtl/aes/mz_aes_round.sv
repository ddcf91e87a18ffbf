// AES round: SubBytes stage, then ShiftRows, MixColumns and AddRoundKey stage

// States are numbers with byte 0 in the top byte, column-major as in FIPS-197.
// AES-128 blocks leave round 10 without MixColumns and pass rounds 11 to 14
// unchanged, so those rounds carry the unsubstituted state beside the
// S-boxes to keep the bypass multiplexer out of the S-box stage.
module mz_aes_round
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    parameter  int unsigned Round = 1,
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input block_t in_state,
    input block_t in_mapped,
    input blk_tag_t in_tag,

    // Round-key read, issued as the block enters
    output logic rk_re,
    output logic [SessW-1:0] rk_raddr,
    input block_t rk_rdata,

    output logic out_valid,
    output block_t out_state,
    output block_t out_mapped,
    output blk_tag_t out_tag
);
  localparam bit CanPass = Round > Rounds128;
  localparam bit CanEnd128 = Round == Rounds128;
  localparam bit AlwaysLast = Round == Rounds;

  logic sub_valid;
  block_t sub_state;
  block_t sub_carry;
  blk_tag_t sub_tag;
  block_t substituted;
  block_t shifted;
  block_t mixed;
  block_t keyed;
  logic pass;
  logic last_round;

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [7:0] state_byte(input block_t state, input int index);
    return state[127-8*index-:8];
  endfunction

  assign rk_re = in_valid;
  assign rk_raddr = SessW'(in_tag.sid);

  // Substitute every byte. After round 1 the previous round has already
  // mapped the state into the composite field, which keeps the S-box stage
  // to the part of the S-box after the map.
  localparam bit FirstRound = Round == 1;

  for (genvar i = 0; i < 16; i++) begin : g_sbox
    mz_aes_sbox #(
        .MapIn(FirstRound)
    ) u_sbox (
        .in (FirstRound ? in_state[8*i+:8] : in_mapped[8*i+:8]),
        .out(substituted[8*i+:8])
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sub_valid <= 1'b0;
    end else begin
      sub_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    sub_state <= substituted;
    sub_tag   <= in_tag;
  end

  if (CanPass) begin : g_carry
    always_ff @(posedge clk) begin
      sub_carry <= in_state;
    end
  end else begin : g_no_carry
    assign sub_carry = '0;
  end

  // Shift rows: row r of column c comes from column c + r
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        shifted[127-8*(4*column+row)-:8] = state_byte(sub_state, 4 * ((column + row) % 4) + row);
      end
    end
  end

  // Mix each column
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      logic [3:0][7:0] a;
      for (int row = 0; row < 4; row++) begin
        a[row] = state_byte(shifted, 4 * column + row);
      end
      for (int row = 0; row < 4; row++) begin
        mixed[127-8*(4*column+row)-:8] = xtime(a[row]) ^ xtime(a[(row+1)%4]) ^ a[(row+1)%4] ^
            a[(row+2)%4] ^ a[(row+3)%4];
      end
    end
  end

  assign pass = CanPass && !sub_tag.aes256;
  assign last_round = AlwaysLast || (CanEnd128 && !sub_tag.aes256);
  assign keyed = (last_round ? shifted : mixed) ^ rk_rdata;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= sub_valid;
    end
  end

  // Map the next state for the S-boxes of the next round
  block_t next_state;
  block_t next_mapped;

  assign next_state = pass ? sub_carry : keyed;

  for (genvar i = 0; i < 16; i++) begin : g_map
    mz_aes_sbox #(
        .MapOnly(1'b1)
    ) u_map (
        .in (next_state[8*i+:8]),
        .out(next_mapped[8*i+:8])
    );
  end

  always_ff @(posedge clk) begin
    out_state  <= next_state;
    out_mapped <= next_mapped;
    out_tag    <= sub_tag;
  end
endmodule
