// Session hash key powers

module mz_ghash_pow
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned PowAddrW = $clog2(CfgSessions * Powers),
    localparam int unsigned HsPowAddrW = SessW + HsChainW
) (
    input logic clk,
    input logic rst,

    mz_aes_key_if.mon key,
    input logic inst,
    input logic [SessW-1:0] inst_sid,
    output logic [CfgSessions-1:0] pow_valid,

    output logic mul_req,
    input logic mul_gnt,
    output gblock_t mul_a,
    output gblock_t mul_b,
    output logic [MulCtxW-1:0] mul_ctx,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag,

    // Powers H^1 to H^19 of every session
    input logic pow_re,
    input logic [PowAddrW-1:0] pow_raddr,
    output gblock_t pow_rdata,

    output logic hkey_we,
    output logic [SessW-1:0] hkey_waddr,
    output gblock_t [1:0] hkey_wdata,

    output logic hs_pow_we,
    output logic [HsPowAddrW-1:0] hs_pow_waddr,
    output gblock_t hs_pow_wdata
);
  localparam logic [MulCtxW-1:0] CtxPowers = MulCtxW'(BuildContexts);

  typedef enum logic [1:0] {
    P_IDLE,
    P_LOAD,
    P_MUL,
    P_WAIT
  } pow_state_e;

  pow_state_e pow_state;
  logic [CfgSessions-1:0][1:0] key_count;
  logic key_pop;
  logic key_empty;
  logic unused_key_full;
  logic [$clog2(4+1)-1:0] unused_key_count;
  logic [SessW+127:0] key_head;
  logic [PowW-1:0] pow_k;
  gblock_t pow_prev;
  gblock_t pow_h1;
  logic [SessW-1:0] pow_sid;
  logic pow_done;
  gblock_t pow_product;
  logic pow_seen;
  logic pow_we;
  logic [PowAddrW-1:0] pow_waddr;
  gblock_t pow_wdata;
  logic pow_we_q;
  logic [PowAddrW-1:0] pow_waddr_q;
  gblock_t pow_wdata_q;

  // Powers count only when made from the newest key of the session. An
  // install voids them at once, because its new key arrives later.
  always_ff @(posedge clk) begin
    if (rst) begin
      pow_valid <= '0;
      key_count <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        logic add;
        logic done;
        add  = key.done && SessW'(key.done_sid) == SessW'(s);
        done = pow_done && pow_sid == SessW'(s);
        key_count[s] <= key_count[s] + 2'(add) - 2'(done);
        if (add || (inst && inst_sid == SessW'(s))) begin
          pow_valid[s] <= 1'b0;
        end else if (done && key_count[s] == 2'd1) begin
          pow_valid[s] <= 1'b1;
        end
      end
    end
  end

  // Key queue: one entry for every install whose powers are not made yet
  mz_fifo #(
      .Width(SessW + 128),
      .Depth(4)
  ) u_keys (
      .clk  (clk),
      .rst  (rst),
      .push (key.done),
      .wdata({SessW'(key.done_sid), byte_order(key.h)}),
      .pop  (key_pop),
      .rdata(key_head),
      .empty(key_empty),
      .full (unused_key_full),
      .count(unused_key_count)
  );

  // The key interface carries byte 0 in the top bits
  function automatic gblock_t byte_order(input logic [127:0] value);
    gblock_t result;
    for (int k = 0; k < 16; k++) begin
      result[8*k+:8] = value[8*(15-k)+:8];
    end
    return result;
  endfunction

  // Powers H^2 to H^19, one step after the other at install
  assign key_pop = pow_state == P_IDLE && !key_empty;

  always_comb begin
    pow_product = '0;
    pow_seen = 1'b0;
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_PRE && res_tag[l].ctx == CtxPowers) begin
        pow_product = res_p[l];
        pow_seen = 1'b1;
      end
    end
  end

  assign pow_done = pow_state == P_WAIT && pow_seen && pow_k == PowW'(Powers);

  always_ff @(posedge clk) begin
    if (rst) begin
      pow_state <= P_IDLE;
      pow_k <= '0;
      pow_sid <= '0;
    end else begin
      unique case (pow_state)
        P_IDLE: begin
          if (!key_empty) begin
            pow_state <= P_LOAD;
            pow_sid <= key_head[SessW+127:128];
            pow_k <= PowW'(1);
          end
        end
        P_LOAD: begin
          pow_state <= P_MUL;
          pow_k <= PowW'(2);
        end
        P_MUL: begin
          if (mul_gnt) begin
            pow_state <= P_WAIT;
          end
        end
        P_WAIT: begin
          if (pow_seen) begin
            if (pow_k == PowW'(Powers)) begin
              pow_state <= P_IDLE;
            end else begin
              pow_k <= pow_k + 1'b1;
              pow_state <= P_MUL;
            end
          end
        end
        default: pow_state <= P_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pow_state == P_IDLE) begin
      pow_prev <= key_head[127:0];
      pow_h1   <= key_head[127:0];
    end else if (pow_state == P_WAIT && pow_seen) begin
      pow_prev <= pow_product;
    end
  end

  assign pow_we = pow_state == P_LOAD || (pow_state == P_WAIT && pow_seen);
  assign pow_waddr = PowAddrW'(pow_sid) * PowAddrW'(Powers) + PowAddrW'(pow_k) - PowAddrW'(1);
  assign pow_wdata = (pow_state == P_LOAD) ? pow_prev : pow_product;

  // Register the write, because the address is a product of the session
  always_ff @(posedge clk) begin
    if (rst) begin
      pow_we_q <= 1'b0;
    end else begin
      pow_we_q <= pow_we;
    end
  end

  always_ff @(posedge clk) begin
    pow_waddr_q <= pow_waddr;
    pow_wdata_q <= pow_wdata;
  end

  mz_ram_1r1w #(
      .Depth(CfgSessions * Powers),
      .Width(128)
  ) u_pow (
      .clk(clk),
      .we(pow_we_q),
      .waddr(pow_waddr_q),
      .wdata(pow_wdata_q),
      .re(pow_re),
      .raddr(pow_raddr),
      .rdata(pow_rdata)
  );

  assign hs_pow_we = pow_we && pow_k <= PowW'(HsChains);
  assign hs_pow_waddr = {pow_sid, HsChainW'(pow_k - 1'b1)};
  assign hs_pow_wdata = pow_wdata;

  // H and H^2 for the build contexts
  assign hkey_we = pow_state == P_WAIT && pow_seen && pow_k == PowW'(2);
  assign hkey_waddr = pow_sid;
  assign hkey_wdata = {pow_product, pow_h1};

  // Request 0 of the precompute, ahead of the chain steps
  assign mul_req = pow_state == P_MUL;
  assign mul_a = pow_prev;
  assign mul_b = pow_h1;
  assign mul_ctx = CtxPowers;

endmodule
