// Segment descriptor queues, one per session

// Each head descriptor is also held in flops, so a resend and the
// acknowledgment drain never wait on the RAM. The drain frees at most one
// descriptor per cycle; a cumulative ACK over many segments takes that many
// pops, during which desc_avail stays conservative and the ring edge waits.
module mz_rtx_desc
  import mz_pkg::*;
#(
    parameter int unsigned Sessions   = CfgSessions,
    parameter int unsigned PerSession = CfgDescPerSession,
    // Frames a session may have issued and not yet committed
    parameter int unsigned InFlight   = 3
) (
    input logic clk,
    input logic rst,

    // Session start: empty the queue and set the acknowledged point
    input logic reset_valid,
    input sid_t reset_sid,
    input seq_t reset_una,

    // Ring size less one, per session
    input logic [Sessions-1:0][DdrAddrW-1:0] ring_mask,

    // Committed segment with payload
    input logic push_valid,
    input sid_t push_sid,
    input seq_t push_seq,
    input logic [15:0] push_len,
    input logic [15:0] push_sum,

    // Acknowledged point
    input logic una_valid,
    input sid_t una_sid,
    input seq_t una_seq,

    // Sessions with a resend read outstanding
    input logic [Sessions-1:0] rd_hold,

    output logic [Sessions-1:0] desc_avail,
    output logic [Sessions-1:0] head_valid,
    output seq_t head_seq[Sessions],
    output logic [15:0] head_len[Sessions],
    output logic [15:0] head_sum[Sessions],
    output seq_t acked[Sessions],
    // The head is about to be freed or loaded, so it may not name the oldest segment
    output logic [Sessions-1:0] head_settling,

    // New ring edges for the session table
    output logic edge_valid,
    output sid_t edge_sid,
    output seq_t edge_seq
);
  localparam int unsigned SidIdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned IdxW = (PerSession > 1) ? $clog2(PerSession) : 1;
  localparam int unsigned CountW = $clog2(PerSession + 1);
  localparam int unsigned DescW = SeqW + SeqW + 16 + 16;
  localparam int unsigned Depth = Sessions * PerSession;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  // Lowest set bit, as a one-hot vector
  function automatic logic [Sessions-1:0] first_one(input logic [Sessions-1:0] bits);
    logic [Sessions-1:0] lower;
    lower[0] = 1'b0;
    for (int s = 1; s < Sessions; s++) begin
      lower[s] = lower[s-1] | bits[s-1];
    end
    return bits & ~lower;
  endfunction

  function automatic logic [SidIdxW-1:0] encode(input logic [Sessions-1:0] hot);
    logic [SidIdxW-1:0] index;
    index = '0;
    for (int s = 0; s < Sessions; s++) begin
      index = index | (hot[s] ? SidIdxW'(s) : '0);
    end
    return index;
  endfunction

  logic [IdxW-1:0] head_idx[Sessions];
  logic [IdxW-1:0] tail_idx[Sessions];
  logic [CountW-1:0] count[Sessions];
  seq_t una[Sessions];
  seq_t head_end[Sessions];

  // ---------------------------------------------------------------------------
  // Push register
  // ---------------------------------------------------------------------------

  // Session numbers are decoded once into one-hot registers, so no select
  // drives the 64 sessions' logic through a decoder of its own. The commit
  // arrives late in the cycle, so the segment end is added a cycle later.
  logic push_early;
  logic [Sessions-1:0] push_early_hot;
  logic [SidIdxW-1:0] push_early_sid;
  seq_t push_early_seq;
  logic [15:0] push_early_len;
  logic [15:0] push_early_sum;
  logic push_q;
  logic [SidIdxW-1:0] push_sid_q;
  logic [DescW-1:0] push_desc_q;
  logic [Sessions-1:0] pushing;

  always_ff @(posedge clk) begin
    if (rst) begin
      push_early <= 1'b0;
      push_early_hot <= '0;
      push_q <= 1'b0;
      pushing <= '0;
    end else begin
      push_early <= push_valid;
      for (int s = 0; s < Sessions; s++) begin
        push_early_hot[s] <= push_valid && push_sid[SidIdxW-1:0] == SidIdxW'(s);
      end
      push_q  <= push_early;
      pushing <= push_early_hot;
    end
  end

  always_ff @(posedge clk) begin
    push_early_sid <= push_sid[SidIdxW-1:0];
    push_early_seq <= push_seq;
    push_early_len <= push_len;
    push_early_sum <= push_sum;
    push_sid_q <= push_early_sid;
    push_desc_q <= {
      push_early_seq + SeqW'(push_early_len), push_early_seq, push_early_len, push_early_sum
    };
  end

  // ---------------------------------------------------------------------------
  // Pop pick, one cycle ahead of the pop
  // ---------------------------------------------------------------------------

  logic [Sessions-1:0] can_pop;
  logic [Sessions-1:0] can_pop_q;
  logic [Sessions-1:0] pop_ready;
  logic [Sessions-1:0] pick_hot;
  logic [SidIdxW-1:0] pop_sid;
  logic [Sessions-1:0] pop_mark;
  logic [Sessions-1:0] popping;
  logic [Sessions-1:0] resetting;
  logic [Sessions-1:0] multi;
  logic [IdxW-1:0] next_idx[Sessions];
  logic [Sessions-1:0] refill_wait_hot;
  logic [Sessions-1:0] refill_hot;
  logic [DescW-1:0] ram_rdata;

  // A head is done when its end does not pass the acknowledged point. The
  // test is registered, so a head loaded in one cycle can pop three cycles later.
  // Register the install, decoded, before it meets every session's state
  seq_t reset_una_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      resetting <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        resetting[s] <= reset_valid && reset_sid[SidIdxW-1:0] == SidIdxW'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    reset_una_q <= reset_una;
  end

  for (genvar s = 0; s < Sessions; s++) begin : g_can_pop
    seq_t gap;
    assign gap = una[s] - head_end[s];
    assign can_pop[s] = head_valid[s] && !gap[SeqW-1];
    assign multi[s] = count[s] > CountW'(1);
    assign next_idx[s] = head_idx[s] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      can_pop_q <= '0;
    end else begin
      can_pop_q <= can_pop;
    end
  end

  // Skip the session picked last cycle, whose head is cleared only now
  assign pop_ready = can_pop_q & head_valid & ~pop_mark;

  assign pick_hot  = first_one(pop_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      pop_mark <= '0;
    end else begin
      pop_mark <= pick_hot;
    end
  end

  // Encode the picked session from its one-hot mark, after the pick register
  assign pop_sid = encode(pop_mark);

  // An install in between cancels the pop
  assign popping = pop_mark & head_valid & ~resetting;

  // ---------------------------------------------------------------------------
  // Descriptor RAM and refill of the head
  // ---------------------------------------------------------------------------

  // The RAM pins load one register each: every address and enable reaches all
  // the macros, so a select or adder in front of them would not meet the clock.
  // A refill read is therefore issued one cycle after its pop, and a write
  // lands one cycle after its push, still a cycle before any read of it.
  logic refill_re;
  logic [IdxW-1:0] pop_next;
  logic [IdxW-1:0] push_tail;
  logic ram_we_q;
  logic [AddrW-1:0] ram_waddr_q;
  logic [DescW-1:0] ram_wdata_q;
  logic ram_re_q;
  logic [AddrW-1:0] ram_raddr_q;

  assign refill_re = |(popping & multi);

  always_comb begin
    pop_next  = '0;
    push_tail = '0;
    for (int s = 0; s < Sessions; s++) begin
      pop_next  = pop_next | (pop_mark[s] ? next_idx[s] : '0);
      push_tail = push_tail | (pushing[s] ? tail_idx[s] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ram_we_q <= 1'b0;
      ram_re_q <= 1'b0;
    end else begin
      ram_we_q <= push_q;
      ram_re_q <= refill_re;
    end
  end

  always_ff @(posedge clk) begin
    ram_waddr_q <= AddrW'({push_sid_q, push_tail});
    ram_wdata_q <= push_desc_q;
    ram_raddr_q <= AddrW'({pop_sid, pop_next});
  end

  mz_ram_1r1w #(
      .Depth(Depth),
      .Width(DescW)
  ) u_ram (
      .clk(clk),
      .we(ram_we_q),
      .waddr(ram_waddr_q),
      .wdata(ram_wdata_q),
      .re(ram_re_q),
      .raddr(ram_raddr_q),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      refill_wait_hot <= '0;
      refill_hot <= '0;
    end else begin
      refill_wait_hot <= popping & multi;
      refill_hot <= refill_wait_hot & ~resetting;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue state per session
  // ---------------------------------------------------------------------------

  logic [Sessions-1:0] push_load;
  logic [Sessions-1:0] refill_load;

  for (genvar s = 0; s < Sessions; s++) begin : g_load
    assign push_load[s] = pushing[s] && (count[s] == '0 || (popping[s] && count[s] == CountW'(1)));
    assign refill_load[s] = refill_hot[s] && !resetting[s];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_valid <= '0;
      for (int s = 0; s < Sessions; s++) begin
        head_idx[s] <= '0;
        tail_idx[s] <= '0;
        count[s] <= '0;
      end
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        if (resetting[s]) begin
          head_idx[s] <= '0;
          tail_idx[s] <= '0;
          count[s] <= '0;
          head_valid[s] <= 1'b0;
        end else begin
          if (pushing[s]) begin
            tail_idx[s] <= tail_idx[s] + 1'b1;
          end
          if (popping[s]) begin
            head_idx[s] <= next_idx[s];
          end
          count[s] <= count[s] + CountW'(pushing[s]) - CountW'(popping[s]);

          if (push_load[s] || refill_load[s]) begin
            head_valid[s] <= 1'b1;
          end else if (popping[s]) begin
            head_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sessions; s++) begin
      if (push_load[s]) begin
        {head_end[s], head_seq[s], head_len[s], head_sum[s]} <= push_desc_q;
      end else if (refill_load[s]) begin
        {head_end[s], head_seq[s], head_len[s], head_sum[s]} <= ram_rdata;
      end
    end
  end

  // Acknowledged point per session
  always_ff @(posedge clk) begin
    for (int s = 0; s < Sessions; s++) begin
      if (resetting[s]) begin
        una[s] <= reset_una_q;
      end else if (una_valid && una_sid[SidIdxW-1:0] == SidIdxW'(s)) begin
        una[s] <= una_seq;
      end
    end
  end

  assign acked = una;

  for (genvar s = 0; s < Sessions; s++) begin : g_settling
    assign head_settling[s] = can_pop[s] || can_pop_q[s] || pop_mark[s] || pushing[s] ||
        push_early_hot[s] ||
        (count[s] != '0 && !head_valid[s]);
  end

  // Leave room for the frames already issued and the pushes not yet counted
  always_ff @(posedge clk) begin
    if (rst) begin
      desc_avail <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        desc_avail[s] <= ({1'b0, count[s]} + (CountW + 1)'(pushing[s]) +
            (CountW + 1)'(push_early_hot[s]) +
            (CountW + 1)'(push_valid && push_sid[SidIdxW-1:0] == SidIdxW'(s)) +
            (CountW + 1)'(InFlight)) < (CountW + 1)'(PerSession + 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring edges
  // ---------------------------------------------------------------------------

  // The edge is one ring size past the first byte of the oldest segment that
  // is not wholly acknowledged, so a resend never finds its acknowledged part
  // overwritten. It moves only while the head is settled and no resend read
  // of the session is outstanding, and it may lag, which only holds frames.
  logic [Sessions-1:0] edge_dirty;
  logic [Sessions-1:0] hold_q;
  logic [Sessions-1:0] edge_ready;
  logic edge_any;
  logic edge_out;
  logic [Sessions-1:0] edge_pick;
  logic edge_pick_valid;
  logic [Sessions-1:0] edge_pick_hot;
  logic floor_valid;
  sid_t floor_sid;
  seq_t floor_seq;
  seq_t floor_mask;

  assign edge_ready = edge_dirty & ~head_settling & ~rd_hold;
  assign edge_valid = edge_out && !resetting[edge_sid[SidIdxW-1:0]];

  assign edge_any   = |edge_ready;
  assign edge_pick  = first_one(edge_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      edge_dirty <= '0;
      hold_q <= '0;
      edge_pick_valid <= 1'b0;
      floor_valid <= 1'b0;
      edge_out <= 1'b0;
    end else begin
      // An install drops the edges of the session still in the pipeline
      hold_q <= rd_hold;
      edge_pick_valid <= edge_any && !(|(edge_pick & resetting));
      floor_valid <= edge_pick_valid && !(|(edge_pick_hot & resetting));
      edge_out <= floor_valid && !resetting[floor_sid[SidIdxW-1:0]];
      for (int s = 0; s < Sessions; s++) begin
        if (edge_pick[s]) begin
          edge_dirty[s] <= 1'b0;
        end
        if (resetting[s] || push_load[s] || refill_load[s] || (hold_q[s] && !rd_hold[s]) ||
            (una_valid && una_sid[SidIdxW-1:0] == SidIdxW'(s))) begin
          edge_dirty[s] <= 1'b1;
        end
      end
    end
  end

  // Select the floor, then add the ring size
  always_ff @(posedge clk) begin
    seq_t floor_pick;
    seq_t mask_pick;
    floor_pick = '0;
    mask_pick  = '0;
    for (int s = 0; s < Sessions; s++) begin
      floor_pick = floor_pick | (edge_pick_hot[s] ? (head_valid[s] ? head_seq[s] : una[s]) : '0);
      mask_pick  = mask_pick | (edge_pick_hot[s] ? SeqW'(ring_mask[s]) : '0);
    end
    edge_pick_hot <= edge_pick;
    floor_sid <= sid_t'(encode(edge_pick_hot));
    floor_seq <= floor_pick;
    floor_mask <= mask_pick;
    edge_sid <= floor_sid;
    edge_seq <= floor_seq + floor_mask + 1'b1;
  end
endmodule
