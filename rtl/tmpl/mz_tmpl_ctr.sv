// Per-session application counters

module mz_tmpl_ctr
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,

    // Fire read, data one cycle later
    input logic rd_en,
    input sid_t rd_sid,
    output ctr_word_t rd_word,
    output logic [AppCtrs-1:0][CtrAddW-1:0] rd_pend,

    // Frame commits
    mz_ctr_if.dst ctr,

    // Install zeroes the session's counters
    input  logic zero_valid,
    input  sid_t zero_sid,
    output logic zero_busy,

    // CTR_SET
    input logic set_start,
    input sid_t set_sid,
    input logic [7:0] set_ctr,
    input bin_ctr_t set_value,
    output logic set_done,
    output status_e set_status
);
  localparam int unsigned CtrIdxW = (AppCtrs > 1) ? $clog2(AppCtrs) : 1;
  localparam int unsigned QueueCountW = $clog2(CommitDepth + 1);
  localparam int unsigned QueueIdxW = $clog2(CommitDepth);
  localparam int unsigned ConvSteps = AppCtrW;

  typedef enum logic [1:0] {
    OP_COMMIT,
    OP_SET
  } op_kind_e;

  typedef enum logic [1:0] {
    SET_IDLE,
    SET_CONVERT,
    SET_QUEUED
  } set_state_e;

  typedef struct packed {
    sid_t sid;
    ctr_mask_t mask;
  } commit_t;

  // Counter RAM ports
  logic ram_re;
  logic [SessAddrW-1:0] ram_raddr;
  logic ram_we;
  logic [SessAddrW-1:0] ram_waddr;
  ctr_word_t ram_wdata;
  ctr_word_t ram_rdata;

  // Commit queue, searched by fire reads
  commit_t queue[CommitDepth];
  logic [QueueCountW-1:0] queue_count;
  logic queue_push;
  logic queue_pop;

  // Operation between its read and its write
  logic op_valid;
  op_kind_e op_kind;
  sid_t op_sid;
  ctr_mask_t op_mask;

  // Pending zeroes and CTR_SET state
  logic [CfgSessions-1:0] zero_pending;
  logic [CfgSessions-1:0] zero_next;
  logic zero_any;
  logic zero_issue;
  sid_t zero_pick;
  set_state_e set_state;
  sid_t set_sid_q;
  logic [CtrIdxW-1:0] set_ctr_q;
  bin_ctr_t set_shift;
  bin_ctr_t set_bin;
  bcd_ctr_t set_bcd;
  logic [6:0] set_step;
  logic [4:0] set_extra;
  logic set_hit;

  logic engine_free;
  logic issue_commit;
  logic issue_set;

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(CtrWordW)
  ) u_ram (
      .clk(clk),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  assign rd_word = ram_rdata;

  // Pick the next engine operation. Fire reads own the read port.
  always_comb begin
    zero_pick = '0;
    for (int s = CfgSessions - 1; s >= 0; s--) begin
      if (zero_pending[s]) begin
        zero_pick = sid_t'(s);
      end
    end
  end

  assign zero_busy = zero_any;
  assign engine_free = !op_valid;
  assign zero_issue = engine_free && zero_busy;
  assign issue_commit = engine_free && !zero_busy && !rd_en && (queue_count != '0);
  assign issue_set = engine_free && !zero_busy && !rd_en && (queue_count == '0) &&
      (set_state == SET_QUEUED) && (set_extra == '0);

  // Commits of the set counter after dispatch advance the set value
  assign set_hit = ctr.valid && (ctr.sid == set_sid_q) && ctr.inc_mask[set_ctr_q];
  assign queue_pop = issue_commit;
  assign queue_push = ctr.valid && (ctr.inc_mask != '0);

  assign ram_re = rd_en || issue_commit || issue_set;
  assign ram_raddr = rd_en ? SessAddrW'(rd_sid) : issue_commit ? SessAddrW'(queue[0].sid) :
      SessAddrW'(set_sid_q);

  // Write zeroes at once, or the updated word after its read
  always_comb begin
    ram_we = 1'b0;
    ram_waddr = SessAddrW'(op_sid);
    ram_wdata = ram_rdata;
    if (op_valid) begin
      ram_we = 1'b1;
      for (int c = 0; c < AppCtrs; c++) begin
        if (op_kind == OP_COMMIT && op_mask[c]) begin
          ram_wdata.bin[c] = ram_rdata.bin[c] + AppCtrW'(1);
          ram_wdata.bcd[c] = (&ram_rdata.bin[c]) ? '0 :
              bcd_add_small(ram_rdata.bcd[c], CtrAddW'(1));
        end else if (op_kind == OP_SET && CtrIdxW'(c) == set_ctr_q) begin
          ram_wdata.bin[c] = set_bin;
          ram_wdata.bcd[c] = set_bcd;
        end
      end
    end else if (zero_issue) begin
      ram_we = 1'b1;
      ram_waddr = SessAddrW'(zero_pick);
      ram_wdata = '0;
    end
  end

  // Count commits not yet in RAM for the session being read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      for (int c = 0; c < AppCtrs; c++) begin
        logic [CtrAddW-1:0] count;
        count = '0;
        for (int e = 0; e < CommitDepth; e++) begin
          if ((QueueCountW'(e) < queue_count) && (queue[e].sid == rd_sid) && queue[e].mask[c]) begin
            count = count + CtrAddW'(1);
          end
        end
        if (op_valid && (op_kind == OP_COMMIT) && (op_sid == rd_sid) && op_mask[c]) begin
          count = count + CtrAddW'(1);
        end
        rd_pend[c] <= count;
      end
    end
  end

  // Commit queue
  always_ff @(posedge clk) begin
    if (rst) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + QueueCountW'(queue_push) - QueueCountW'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e + 1 < CommitDepth; e++) begin
      if (queue_pop) begin
        queue[e] <= queue[e+1];
      end
    end
    if (queue_push) begin
      queue[QueueIdxW'(queue_pop?queue_count-QueueCountW'(1) : queue_count)] <= '{
          sid: ctr.sid,
          mask: ctr.inc_mask
      };
    end
  end

  // Engine operation in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= issue_commit || issue_set;
    end
    if (issue_commit) begin
      op_kind <= OP_COMMIT;
      op_sid  <= queue[0].sid;
      op_mask <= queue[0].mask;
    end else if (issue_set) begin
      op_kind <= OP_SET;
      op_sid  <= set_sid_q;
      op_mask <= '0;
    end
  end

  // Sessions waiting to be zeroed. Whether any waits is a register of its
  // own, because it gates every other engine operation.
  always_comb begin
    zero_next = zero_pending;
    for (int s = 0; s < CfgSessions; s++) begin
      if (zero_valid && (zero_sid == sid_t'(s))) begin
        zero_next[s] = 1'b1;
      end else if (zero_issue && (zero_pick == sid_t'(s))) begin
        zero_next[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      zero_pending <= '0;
      zero_any <= 1'b0;
    end else begin
      zero_pending <= zero_next;
      zero_any <= |zero_next;
    end
  end

  // CTR_SET: check, convert to BCD, then write through the engine. The
  // command is taken whether or not its fields pass, because the check
  // arrives late, and only the state follows the check. The reset comes
  // last and takes the control state alone.
  always_ff @(posedge clk) begin
    set_done <= 1'b0;
    case (set_state)
      SET_IDLE: begin
        if (set_start) begin
          set_sid_q <= set_sid;
          set_ctr_q <= CtrIdxW'(set_ctr);
          set_bin   <= set_value;
          set_shift <= set_value;
          set_bcd   <= '0;
          set_step  <= '0;
          set_extra <= '0;
          if (({1'b0, set_sid} >= (SidW + 1)'(CfgSessions)) || (set_ctr >= 8'(AppCtrs))) begin
            set_done   <= 1'b1;
            set_status <= ST_BAD_FIELD;
          end else begin
            set_state <= SET_CONVERT;
          end
        end
      end

      // Double dabble, one bit a cycle
      SET_CONVERT: begin
        logic [BcdW-2:0] adjusted;
        for (int digit = 0; digit < BcdDigits - 1; digit++) begin
          adjusted[digit*4+:4] = (set_bcd[digit*4+:4] >= 4'd5) ? set_bcd[digit*4+:4] + 4'd3 :
              set_bcd[digit*4+:4];
        end
        // The top digit never reaches 5 for a 64-bit value
        adjusted[BcdW-2-:3] = set_bcd[BcdW-2-:3];
        set_bcd   <= {adjusted, set_shift[AppCtrW-1]};
        set_shift <= set_shift << 1;
        set_step  <= set_step + 7'd1;
        set_extra <= set_extra + 5'(set_hit);
        if (set_step == 7'(ConvSteps - 1)) begin
          set_state <= SET_QUEUED;
        end
      end

      // Add the commits seen so far, one a cycle
      SET_QUEUED: begin
        if (set_extra != '0) begin
          set_bin <= set_bin + AppCtrW'(1);
          set_bcd <= (&set_bin) ? '0 : bcd_add_small(set_bcd, CtrAddW'(1));
        end
        // Form both counts apart from the issue, which arrives late
        if (set_hit && !issue_set) begin
          set_extra <= set_extra - 5'(set_extra != '0) + 5'd1;
        end else begin
          set_extra <= set_extra - 5'(set_extra != '0);
        end
        if (issue_set) begin
          set_state <= SET_IDLE;
        end
      end

      default: set_state <= SET_IDLE;
    endcase

    // Complete once the word is written
    if (op_valid && (op_kind == OP_SET)) begin
      set_done   <= 1'b1;
      set_status <= ST_OK;
    end

    if (rst) begin
      set_state <= SET_IDLE;
      set_done  <= 1'b0;
    end
  end
endmodule
