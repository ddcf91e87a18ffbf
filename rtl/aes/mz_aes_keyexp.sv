// AES key expander and round-key RAMs

// Round key 0 never enters the pipeline: it is folded into the whitened nonce
// base (iv || 0 xor round key 0) that the scheduler keeps per session, so the
// 14 RAMs hold round keys 1 to 14. One round key is made every two cycles,
// with SubWord in a cycle of its own, because an S-box takes most of a cycle.
module mz_aes_keyexp
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1
) (
    input logic clk,
    input logic rst,

    mz_aes_key_if.dst key,

    // Session state and whitened nonce base
    output logic sess_set,
    output logic [SessW-1:0] sess_sid,
    output gen_t sess_gen,
    output logic sess_aes256,
    output block_t sess_base,

    // Hash key block through the pipeline
    output logic hash_valid,
    input logic hash_ready,
    output blk_tag_t hash_tag,
    output block_t hash_block,
    input logic hash_done,
    input block_t hash_result,

    // First two records to build
    output logic start_valid,
    input logic start_ready,
    output logic [SessW-1:0] start_sid,
    output rec_t start_rec,

    input logic [Rounds:1] rk_re,
    input logic [Rounds:1][SessW-1:0] rk_raddr,
    output block_t [Rounds:1] rk_rdata
);
  typedef enum logic [2:0] {
    KX_IDLE,
    KX_LOAD,
    KX_SUB,
    KX_MIX,
    KX_HASH,
    KX_WAIT,
    KX_START
  } kx_state_e;

  kx_state_e state;
  sid_t sid_q;
  gen_t gen_q;
  logic aes256_q;
  logic [255:0] key_q;
  logic [95:0] iv_q;
  rec_t rec_q;
  logic [3:0] round;
  block_t prev1;
  block_t prev2;
  logic [31:0] sub_word;
  logic [31:0] sub_q;
  logic rotate;
  logic [7:0] rcon;
  logic [31:0] temp;
  block_t base;
  logic [3:0][31:0] words;
  block_t next_key;
  block_t key0;
  logic rk_we;
  logic [3:0] rk_wround;
  block_t rk_wdata;
  logic [3:0] last_round;
  logic waiting;

  assign key.ready = (state == KX_IDLE);
  assign key0 = aes256_q ? key_q[255:128] : key_q[127:0];
  assign last_round = aes256_q ? 4'(Rounds) : 4'(Rounds128);

  // Sequence one install
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= KX_IDLE;
    end else begin
      case (state)
        KX_IDLE: begin
          if (key.valid) begin
            state <= KX_LOAD;
          end
        end
        KX_LOAD: state <= KX_SUB;
        KX_SUB:  state <= KX_MIX;
        KX_MIX:  state <= (round == last_round) ? KX_HASH : KX_SUB;
        KX_HASH: begin
          if (hash_ready) begin
            state <= KX_WAIT;
          end
        end
        KX_WAIT: begin
          if (hash_done) begin
            state <= KX_START;
          end
        end
        KX_START: begin
          if (start_ready) begin
            state <= KX_IDLE;
          end
        end
        default: state <= KX_IDLE;
      endcase
    end
  end

  // Capture the request
  always_ff @(posedge clk) begin
    if (state == KX_IDLE && key.valid) begin
      sid_q <= key.sid;
      gen_q <= key.gen;
      aes256_q <= (key.mode == MODE_AES256);
      key_q <= key.key;
      iv_q <= key.iv;
      rec_q <= key.rec;
    end
  end

  // SubWord of the last word, rotated for AES-128 and even AES-256 rounds.
  // The S-box input is registered with prev1, already rotated, to keep the
  // rotate choice out of the S-box cycle.
  logic [31:0] sub_in;

  function automatic logic [31:0] rot_word(input logic [31:0] word);
    return {word[23:0], word[31:24]};
  endfunction

  assign rotate = !aes256_q || !round[0];
  for (genvar i = 0; i < 4; i++) begin : g_sub
    mz_aes_sbox u_sbox (
        .in (sub_in[8*i+:8]),
        .out(sub_word[8*i+:8])
    );
  end

  always_comb begin
    case (aes256_q ? {1'b0, round[3:1]} : round)
      4'd1: rcon = 8'h01;
      4'd2: rcon = 8'h02;
      4'd3: rcon = 8'h04;
      4'd4: rcon = 8'h08;
      4'd5: rcon = 8'h10;
      4'd6: rcon = 8'h20;
      4'd7: rcon = 8'h40;
      4'd8: rcon = 8'h80;
      4'd9: rcon = 8'h1b;
      4'd10: rcon = 8'h36;
      default: rcon = 8'h00;
    endcase
  end

  // Chain the four words of the next round key
  assign temp = sub_q ^ (rotate ? {rcon, 24'h0} : 32'h0);
  assign base = aes256_q ? prev2 : prev1;
  assign words[3] = base[127:96] ^ temp;
  assign words[2] = base[95:64] ^ words[3];
  assign words[1] = base[63:32] ^ words[2];
  assign words[0] = base[31:0] ^ words[1];
  assign next_key = words;

  always_ff @(posedge clk) begin
    case (state)
      KX_LOAD: begin
        prev1  <= key_q[127:0];
        prev2  <= key_q[255:128];
        round  <= aes256_q ? 4'd2 : 4'd1;
        sub_in <= rot_word(key_q[31:0]);
      end
      KX_SUB: sub_q <= sub_word;
      KX_MIX: begin
        prev1  <= next_key;
        prev2  <= prev1;
        round  <= round + 4'd1;
        sub_in <= (!aes256_q || round[0]) ? rot_word(next_key[31:0]) : next_key[31:0];
      end
      default: begin
      end
    endcase
  end

  // Write round key 1 of AES-256 at load, every later key after its mix
  assign rk_we = (state == KX_LOAD && aes256_q) || state == KX_MIX;
  assign rk_wround = (state == KX_LOAD) ? 4'd1 : round;
  assign rk_wdata = (state == KX_LOAD) ? key_q[127:0] : next_key;

  // Register each round-key write before the RAMs. The session number then
  // reaches their 14 address ports through a register of its own. No round
  // key is read within two cycles of its write.
  logic rk_we_q;
  logic [3:0] rk_wround_q;
  logic [SessW-1:0] rk_waddr_q;
  block_t rk_wdata_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      rk_we_q <= 1'b0;
    end else begin
      rk_we_q <= rk_we;
    end
  end

  always_ff @(posedge clk) begin
    rk_wround_q <= rk_wround;
    rk_waddr_q  <= SessW'(sid_q);
    rk_wdata_q  <= rk_wdata;
  end

  for (genvar r = 1; r <= Rounds; r++) begin : g_ram
    mz_ram_1r1w #(
        .Depth(CfgSessions),
        .Width(BlockW)
    ) u_ram (
        .clk(clk),
        .we(rk_we_q && rk_wround_q == 4'(r)),
        .waddr(rk_waddr_q),
        .wdata(rk_wdata_q),
        .re(rk_re[r]),
        .raddr(rk_raddr[r]),
        .rdata(rk_rdata[r])
    );
  end

  // Set the session state and nonce base a cycle after load. Each copy of the
  // session number loads under its own condition, so that synthesis keeps
  // them apart and none of them carries the whole fan-out of sid_q.
  always_ff @(posedge clk) begin
    if (rst) begin
      sess_set <= 1'b0;
    end else begin
      sess_set <= (state == KX_LOAD);
    end
  end

  always_ff @(posedge clk) begin
    if (state == KX_LOAD) begin
      sess_sid <= SessW'(sid_q);
      sess_gen <= gen_q;
      sess_aes256 <= aes256_q;
      sess_base <= {iv_q, 32'h0} ^ key0;
    end
  end

  // Hash key: the zero block whitened is round key 0
  assign hash_valid = (state == KX_HASH);
  assign hash_block = key0;
  always_comb begin
    hash_tag = '0;
    hash_tag.kind = BLK_HASH_KEY;
    hash_tag.sid = sid_q;
    hash_tag.gen = gen_q;
    hash_tag.aes256 = aes256_q;
    hash_tag.last = 1'b1;
  end

  assign waiting = (state == KX_WAIT);
  assign key.done = waiting && hash_done;
  assign key.done_sid = sid_q;
  assign key.h = hash_result;

  assign start_valid = (state == KX_START);

  always_ff @(posedge clk) begin
    if (waiting) begin
      start_sid <= SessW'(sid_q);
    end
  end

  assign start_rec = rec_q;
endmodule
