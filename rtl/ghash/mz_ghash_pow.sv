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
  localparam int unsigned PickSize = 8;
  localparam int unsigned PickGroups = (CfgSessions + PickSize - 1) / PickSize;

  // Sessions of one pick group
  function automatic logic [CfgSessions-1:0] group_mask(input int group);
    logic [CfgSessions-1:0] mask;
    for (int s = 0; s < CfgSessions; s++) begin
      mask[s] = (s / PickSize) == group;
    end
    return mask;
  endfunction

  typedef enum logic [2:0] {
    P_IDLE,
    P_READ,
    P_KEY,
    P_LOAD,
    P_MUL,
    P_WAIT
  } pow_state_e;

  pow_state_e pow_state;
  logic key_we;
  logic [SessW-1:0] key_sid;
  logic [CfgSessions-1:0] key_hot;
  gblock_t key_h;
  logic [CfgSessions-1:0] key_wait;
  logic [CfgSessions-1:0] key_after;
  logic [CfgSessions-1:0] key_cand_q;
  logic [CfgSessions-1:0] key_pick_onehot;
  logic [SessW-1:0] key_pick;
  logic [SessW-1:0] key_pick_q;
  logic key_pick_any_q;
  logic [CfgSessions-1:0] key_mask;
  gblock_t key_rdata;
  logic pow_void;
  logic inst_q;
  logic [SessW-1:0] inst_sid_q;
  logic [PowW-1:0] pow_k;
  gblock_t pow_prev;
  gblock_t pow_h1;
  logic [SessW-1:0] pow_sid;
  logic [PowAddrW-1:0] pow_base;
  logic pow_done;
  gblock_t pow_product;
  logic pow_seen;
  logic pow_we;
  logic [PowAddrW-1:0] pow_waddr;
  gblock_t pow_wdata;
  logic pow_we_q;
  logic [PowAddrW-1:0] pow_waddr_q;
  gblock_t pow_wdata_q;

  // The key interface carries byte 0 in the top bits
  function automatic gblock_t byte_order(input logic [127:0] value);
    gblock_t result;
    for (int k = 0; k < 16; k++) begin
      result[8*k+:8] = value[8*(15-k)+:8];
    end
    return result;
  endfunction

  // Register each new key, and each install for the cycle after a pick
  always_ff @(posedge clk) begin
    if (rst) begin
      key_we <= 1'b0;
      inst_q <= 1'b0;
    end else begin
      key_we <= key.done;
      inst_q <= inst;
    end
  end

  always_ff @(posedge clk) begin
    inst_sid_q <= inst_sid;
  end

  // Load the key write only with a new key, so that synthesis cannot merge its session
  // with the key expander's round-key address, and decode the session as it is
  // registered, because the wait and valid bits of every session read it
  always_ff @(posedge clk) begin
    if (key.done) begin
      key_sid <= SessW'(key.done_sid);
      key_h   <= byte_order(key.h);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      key_hot <= '0;
    end else begin
      key_hot <= key.done ? CfgSessions'(1) << key.done_sid : '0;
    end
  end

  // Keep the newest key of every session, so a burst of installs can never
  // overflow the store. A key that waits when a newer one arrives is useless
  // and is overwritten.
  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(128)
  ) u_keys (
      .clk(clk),
      .we(key_we),
      .waddr(key_sid),
      .wdata(key_h),
      .re(pow_state == P_READ),
      .raddr(pow_sid),
      .rdata(key_rdata)
  );

  // Sessions whose key waits for its powers. A new key sets the bit even in
  // the cycle that reads the old one, and an install drops the key of the
  // previous connection.
  always_ff @(posedge clk) begin
    if (rst) begin
      key_wait <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        if (inst && inst_sid == SessW'(s)) begin
          key_wait[s] <= 1'b0;
        end else if (key_hot[s]) begin
          key_wait[s] <= 1'b1;
        end else if (pow_state == P_READ && pow_sid == SessW'(s)) begin
          key_wait[s] <= 1'b0;
        end
      end
    end
  end

  // Pick the next waiting session after the last one served, two cycles
  // ahead. The mask marks the sessions above the last one served.
  assign key_after = key_wait & key_mask;

  always_ff @(posedge clk) begin
    key_cand_q <= (key_after != '0) ? key_after : key_wait;
  end

  // Take the lowest candidate in groups of eight. Each bit is cleared by the
  // bits below it through a reduction tree, because the carry of a two's
  // complement pick runs through every session.
  always_comb begin
    logic [PickGroups-1:0] group_any;
    logic [PickGroups-1:0] group_first;
    for (int g = 0; g < PickGroups; g++) begin
      group_any[g] = (key_cand_q & group_mask(g)) != '0;
    end
    for (int g = 0; g < PickGroups; g++) begin
      group_first[g] = group_any[g] && ((group_any & PickGroups'((1 << g) - 1)) == '0);
    end
    for (int s = 0; s < CfgSessions; s++) begin
      key_pick_onehot[s] = key_cand_q[s] && group_first[s/PickSize] &&
          ((key_cand_q & group_mask(s / PickSize) & CfgSessions'((64'(1) << s) - 1)) == '0);
    end
    key_pick = '0;
    for (int s = 0; s < CfgSessions; s++) begin
      if (key_pick_onehot[s]) begin
        key_pick = key_pick | SessW'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      key_pick_any_q <= 1'b0;
    end else begin
      key_pick_any_q <= key_cand_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    key_pick_q <= key_pick;
  end

  // Powers count only when made from the newest key of the session. An
  // install voids them at once, because its new key arrives later.
  always_ff @(posedge clk) begin
    if (rst) begin
      pow_valid <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        if (key_hot[s] || (inst && inst_sid == SessW'(s))) begin
          pow_valid[s] <= 1'b0;
        end else if (pow_done && pow_sid == SessW'(s) && !key_wait[s] && !pow_void) begin
          pow_valid[s] <= 1'b1;
        end
      end
    end
  end

  // Powers H^2 to H^19, one step after the other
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
      pow_void <= 1'b0;
      key_mask <= '1;
    end else begin
      unique case (pow_state)
        P_IDLE: begin
          if (key_pick_any_q && key_wait[key_pick_q]) begin
            pow_state <= P_READ;
            pow_sid   <= key_pick_q;
            pow_void  <= 1'b0;
            for (int s = 0; s < CfgSessions; s++) begin
              key_mask[s] <= SessW'(s) > key_pick_q;
            end
          end
        end
        P_READ: begin
          pow_state <= P_KEY;
        end
        P_KEY: begin
          pow_state <= P_LOAD;
          pow_k <= PowW'(1);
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
      if ((inst && pow_state != P_IDLE && inst_sid == pow_sid)
          || (inst_q && pow_state == P_READ && inst_sid_q == pow_sid)) begin
        pow_void <= 1'b1;
      end
    end
  end

  // Form the session's first power address once per key
  always_ff @(posedge clk) begin
    if (pow_state == P_READ) begin
      pow_base <= PowAddrW'(pow_sid) * PowAddrW'(Powers);
    end
  end

  always_ff @(posedge clk) begin
    if (pow_state == P_KEY) begin
      pow_prev <= key_rdata;
      pow_h1   <= key_rdata;
    end else if (pow_state == P_WAIT && pow_seen) begin
      pow_prev <= pow_product;
    end
  end

  assign pow_we = pow_state == P_LOAD || (pow_state == P_WAIT && pow_seen);
  assign pow_waddr = pow_base + PowAddrW'(pow_k) - PowAddrW'(1);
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
