// Record build contexts and their Horner chains

module mz_ghash_chain
  import mz_pkg::*;
  import mz_ghash_pkg::*;
#(
    localparam int unsigned SessW  = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned BlockW = $clog2(KsBlocksPerRecord)
) (
    input logic clk,
    input logic rst,

    // Context given to a record, and the record number of a read-mode start
    input logic start_valid,
    input logic [CtxW-1:0] start_ctx,
    input logic [SessW-1:0] start_sid,
    input logic start_slot,
    input logic start_capture,
    input rec_t start_rec,
    input logic rec_valid,
    input logic [CtxW-1:0] rec_ctx,
    input rec_t rec_value,
    input logic [BuildContexts-1:0] kill,

    // Session keys H and H^2
    input logic [CfgSessions-1:0] pow_valid,
    input logic hkey_we,
    input logic [SessW-1:0] hkey_waddr,
    input gblock_t [1:0] hkey_wdata,

    // Keystream buffer
    output logic ks_req,
    input logic ks_gnt,
    output logic [SessW-1:0] ks_sid,
    output logic ks_slot,
    output logic [BlockW-1:0] ks_block,
    input logic ks_rsp,
    input gblock_t ks_data,
    input logic fill,
    input logic [SessW-1:0] fill_sid,
    input logic fill_slot,
    input logic [BlockW-1:0] fill_block,
    input gblock_t fill_data,
    input rec_t fill_rec,

    // Chain steps on one multiplier request
    output logic mul_req,
    input logic mul_gnt,
    output gblock_t mul_a,
    output gblock_t mul_b,
    output logic [MulCtxW-1:0] mul_ctx,
    input logic [MulLanes-1:0] res_valid,
    input gblock_t [MulLanes-1:0] res_p,
    input mul_tag_t [MulLanes-1:0] res_tag,

    // Context state for the pass and the slot table
    output logic [BuildContexts-1:0] busy,
    output logic [BuildContexts-1:0] killed,
    output logic [BuildContexts-1:0] quiet,
    output logic [BuildContexts-1:0][KsBlocksPerRecord-1:0] have,
    output logic [BuildContexts-1:0][SessW-1:0] ctx_sid,
    output logic [BuildContexts-1:0] ctx_slot,
    output rec_t [BuildContexts-1:0] ctx_rec,
    output gblock_t [BuildContexts-1:0][KsBlocksPerRecord-1:0] stream,
    output gblock_t [BuildContexts-1:0][ChainSteps:0] chain,
    output logic [BuildContexts-1:0][ChainSteps:0] chain_valid,
    output gblock_t [BuildContexts-1:0] h2,
    input logic [BuildContexts-1:0] release_ctx
);
  logic [BuildContexts-1:0] capture;
  logic [BuildContexts-1:0] fill_match;
  logic [BuildContexts-1:0] inflight;
  logic [BuildContexts-1:0] key_ok;
  logic [BuildContexts-1:0] key_wait;
  logic [BuildContexts-1:0][StepW-1:0] next;
  gblock_t [BuildContexts-1:0] h1;

  logic [BuildContexts-1:0][BlockW:0] read_next;
  logic [BuildContexts-1:0] read_want;
  logic read_any;
  logic [CtxW-1:0] read_ctx;
  logic [CtxW-1:0] read_turn;
  logic [mz_aes_pkg::KsReadLatency:1] read_pipe;
  logic [mz_aes_pkg::KsReadLatency:1][CtxW-1:0] read_pipe_ctx;
  logic [mz_aes_pkg::KsReadLatency:1][BlockW-1:0] read_pipe_block;

  logic key_any;
  logic [CtxW-1:0] key_ctx;
  logic key_rd_q;
  logic [CtxW-1:0] key_ctx_q;
  logic [255:0] hkey_rdata;

  logic [BuildContexts-1:0] returned;
  gblock_t returned_p;
  logic [BuildContexts-1:0][MulLatency-1:0] step_pipe;
  logic [BuildContexts-1:0] want;
  logic [CtxW-1:0] turn;
  logic pick_any;
  logic [CtxW-1:0] pick;
  gblock_t [BuildContexts-1:0] operand;

  // Context lifetime
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      killed <= '0;
      capture <= '0;
    end else begin
      for (int c = 0; c < BuildContexts; c++) begin
        if (start_valid && start_ctx == CtxW'(c)) begin
          busy[c] <= 1'b1;
          killed[c] <= 1'b0;
          capture[c] <= start_capture;
        end else if (release_ctx[c]) begin
          busy[c]   <= 1'b0;
          killed[c] <= 1'b0;
        end else if (kill[c] && busy[c]) begin
          killed[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < BuildContexts; c++) begin
      if (start_valid && start_ctx == CtxW'(c)) begin
        ctx_sid[c]  <= start_sid;
        ctx_slot[c] <= start_slot;
        ctx_rec[c]  <= start_rec;
      end else if (rec_valid && rec_ctx == CtxW'(c)) begin
        ctx_rec[c] <= rec_value;
      end
    end
  end

  // Keystream blocks, captured as written or read back. A capture takes only
  // blocks of its own record, because a slot can be taken again while the
  // blocks of its previous rebuild are still in the cipher.
  always_comb begin
    for (int c = 0; c < BuildContexts; c++) begin
      fill_match[c] = fill && busy[c] && capture[c] && ctx_sid[c] == fill_sid
          && ctx_slot[c] == fill_slot && ctx_rec[c] == fill_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      have <= '0;
    end else begin
      for (int c = 0; c < BuildContexts; c++) begin
        if (start_valid && start_ctx == CtxW'(c)) begin
          have[c] <= '0;
        end else begin
          if (fill_match[c]) begin
            have[c][fill_block] <= 1'b1;
          end
          if (ks_rsp && read_pipe[mz_aes_pkg::KsReadLatency]
              && read_pipe_ctx[mz_aes_pkg::KsReadLatency] == CtxW'(c)) begin
            have[c][read_pipe_block[mz_aes_pkg::KsReadLatency]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < BuildContexts; c++) begin
      if (fill_match[c]) begin
        stream[c][fill_block] <= fill_data;
      end
      if (ks_rsp && read_pipe[mz_aes_pkg::KsReadLatency]
          && read_pipe_ctx[mz_aes_pkg::KsReadLatency] == CtxW'(c)) begin
        stream[c][read_pipe_block[mz_aes_pkg::KsReadLatency]] <= ks_data;
      end
    end
  end


  // Read-mode contexts take turns at the read port. A chain uses a block
  // every MulLatency cycles, so two records read together both start their
  // chains at once instead of one after the other.
  always_comb begin
    for (int c = 0; c < BuildContexts; c++) begin
      read_want[c] = busy[c] && !capture[c] && !killed[c]
          && read_next[c] < (BlockW + 1)'(KsBlocksPerRecord);
    end
    read_any = 1'b0;
    read_ctx = '0;
    for (int k = BuildContexts - 1; k >= 0; k--) begin
      logic [CtxW-1:0] c;
      c = read_turn + CtxW'(k);
      if (read_want[c]) begin
        read_any = 1'b1;
        read_ctx = c;
      end
    end
  end

  assign ks_req   = read_any;
  assign ks_sid   = ctx_sid[read_ctx];
  assign ks_slot  = ctx_slot[read_ctx];
  assign ks_block = BlockW'(read_next[read_ctx]);

  always_ff @(posedge clk) begin
    if (rst) begin
      read_next <= '0;
      read_pipe <= '0;
      read_turn <= '0;
    end else begin
      read_pipe <= {read_pipe[mz_aes_pkg::KsReadLatency-1:1], ks_req && ks_gnt};
      if (ks_req && ks_gnt) begin
        read_turn <= read_ctx + 1'b1;
      end
      for (int c = 0; c < BuildContexts; c++) begin
        if (start_valid && start_ctx == CtxW'(c)) begin
          read_next[c] <= '0;
        end else if (ks_req && ks_gnt && read_ctx == CtxW'(c)) begin
          read_next[c] <= read_next[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_pipe_ctx   <= {read_pipe_ctx[mz_aes_pkg::KsReadLatency-1:1], read_ctx};
    read_pipe_block <= {read_pipe_block[mz_aes_pkg::KsReadLatency-1:1], ks_block};
  end

  // Load H and H^2 once the session's powers are made
  always_comb begin
    key_any = 1'b0;
    key_ctx = '0;
    for (int c = BuildContexts - 1; c >= 0; c--) begin
      key_wait[c] = busy[c] && !key_ok[c] && !killed[c] && pow_valid[ctx_sid[c]]
          && !(key_rd_q && key_ctx_q == CtxW'(c));
      if (key_wait[c]) begin
        key_any = 1'b1;
        key_ctx = CtxW'(c);
      end
    end
  end

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(256)
  ) u_hkey (
      .clk(clk),
      .we(hkey_we),
      .waddr(hkey_waddr),
      .wdata(hkey_wdata),
      .re(key_any),
      .raddr(ctx_sid[key_ctx]),
      .rdata(hkey_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      key_rd_q <= 1'b0;
      key_ok   <= '0;
    end else begin
      key_rd_q <= key_any;
      for (int c = 0; c < BuildContexts; c++) begin
        if (start_valid && start_ctx == CtxW'(c)) begin
          key_ok[c] <= 1'b0;
        end else if (key_rd_q && key_ctx_q == CtxW'(c)) begin
          key_ok[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    key_ctx_q <= key_ctx;
    for (int c = 0; c < BuildContexts; c++) begin
      if (key_rd_q && key_ctx_q == CtxW'(c)) begin
        {h2[c], h1[c]} <= hkey_rdata;
      end
    end
  end

  // Products of the chain come back tagged with their context, exactly
  // MulLatency cycles after the grant. The return is taken from a count of
  // the grants, so the next request does not wait for the lane's valid and tag.
  always_ff @(posedge clk) begin
    if (rst) begin
      step_pipe <= '0;
    end else begin
      for (int c = 0; c < BuildContexts; c++) begin
        step_pipe[c] <= {step_pipe[c][MulLatency-2:0], mul_req && mul_gnt && pick == CtxW'(c)};
      end
    end
  end

  always_comb begin
    returned_p = '0;
    for (int c = 0; c < BuildContexts; c++) begin
      returned[c] = step_pipe[c][MulLatency-1];
    end
    for (int l = 0; l < MulLanes; l++) begin
      if (res_valid[l] && res_tag[l].client == CLIENT_PRE
          && res_tag[l].ctx < MulCtxW'(BuildContexts)) begin
        returned_p = res_p[l];
      end
    end
  end

  // A step goes as soon as its block is there and the previous product is
  // back. The returning product is used directly, so a chain that wins the
  // lane at once steps every MulLatency cycles.
  always_comb begin
    for (int c = 0; c < BuildContexts; c++) begin
      logic [BlockW-1:0] step;
      step = BlockW'(next[c]);
      want[c] = busy[c] && key_ok[c] && !killed[c] && next[c] <= StepW'(ChainSteps)
          && have[c][step] && (!inflight[c] || returned[c]);
      operand[c] = (returned[c] ? returned_p : chain[c][step-1]) ^ stream[c][step];
    end
  end

  // Round-robin pick from the context after the last one served
  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int k = BuildContexts - 1; k >= 0; k--) begin
      logic [CtxW-1:0] c;
      c = turn + CtxW'(k);
      if (want[c]) begin
        pick_any = 1'b1;
        pick = c;
      end
    end
  end

  assign mul_req = pick_any;
  assign mul_a   = operand[pick];
  assign mul_b   = h1[pick];
  assign mul_ctx = MulCtxW'(pick);

  always_ff @(posedge clk) begin
    if (rst) begin
      turn <= '0;
      next <= '0;
      inflight <= '0;
      chain_valid <= '0;
    end else begin
      if (mul_req && mul_gnt) begin
        turn <= pick + 1'b1;
      end
      for (int c = 0; c < BuildContexts; c++) begin
        if (start_valid && start_ctx == CtxW'(c)) begin
          next[c] <= StepW'(1);
          inflight[c] <= 1'b0;
          chain_valid[c] <= (ChainSteps + 1)'(1);
        end else begin
          if (returned[c]) begin
            chain_valid[c][next[c]-1'b1] <= 1'b1;
          end
          if (mul_req && mul_gnt && pick == CtxW'(c)) begin
            next[c] <= next[c] + 1'b1;
            inflight[c] <= 1'b1;
          end else if (returned[c]) begin
            inflight[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < BuildContexts; c++) begin
      chain[c][0] <= '0;
      if (returned[c]) begin
        chain[c][next[c]-1'b1] <= returned_p;
      end
    end
  end

  // A context is reused only when nothing of its old record can still land.
  // A read or chain step requested in the release cycle counts too, or its
  // block or product would land in the next record's context.
  always_comb begin
    for (int c = 0; c < BuildContexts; c++) begin
      quiet[c] = !inflight[c] && !(key_rd_q && key_ctx_q == CtxW'(c))
          && !(read_any && read_ctx == CtxW'(c)) && !(pick_any && pick == CtxW'(c));
      for (int k = 1; k <= mz_aes_pkg::KsReadLatency; k++) begin
        if (read_pipe[k] && read_pipe_ctx[k] == CtxW'(c)) begin
          quiet[c] = 1'b0;
        end
      end
    end
  end
endmodule
