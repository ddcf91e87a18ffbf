// Segment descriptor queues, one per session

// Each head descriptor is also held in flops, so a resend and the
// acknowledgment drain never wait on the RAM. The drain frees at most one
// descriptor per cycle; a cumulative ACK over many segments takes that many
// pops, during which desc_avail stays conservative. The ring edge does not
// wait for the drain.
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
    // A descriptor is still free after one or two further pushes
    output logic [Sessions-1:0] desc_after_one,
    output logic [Sessions-1:0] desc_after_two,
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
  // Lowest set bit, in groups of eight and then over the groups, so that no
  // chain runs through all sessions
  function automatic logic [Sessions-1:0] first_one(input logic [Sessions-1:0] bits);
    localparam int unsigned Groups = (Sessions + 7) / 8;
    logic [  Groups-1:0] group_any;
    logic [  Groups-1:0] group_before;
    logic [Sessions-1:0] lower;
    for (int g = 0; g < Groups; g++) begin
      group_any[g] = 1'b0;
      for (int b = 0; b < 8; b++) begin
        if (g * 8 + b < Sessions) begin
          group_any[g] = group_any[g] | bits[g*8+b];
        end
      end
    end
    for (int g = 0; g < Groups; g++) begin
      group_before[g] = 1'b0;
      for (int h = 0; h < g; h++) begin
        group_before[g] = group_before[g] | group_any[h];
      end
    end
    for (int s = 0; s < Sessions; s++) begin
      lower[s] = group_before[s/8];
      for (int t = (s / 8) * 8; t < s; t++) begin
        lower[s] = lower[s] | bits[t];
      end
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
  logic [Sessions-1:0] push_load;
  logic [Sessions-1:0] refill_load;
  logic [DescW-1:0] ram_rdata;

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

  // A head is done when its end does not pass the acknowledged point. The test
  // is registered, so it is dropped in any cycle that pops, loads or clears the
  // head, and never passes to the next head. A head loaded in one cycle can pop
  // three cycles later.
  logic [Sessions-1:0] head_change;

  assign head_change = popping | push_load | refill_load | resetting;

  always_ff @(posedge clk) begin
    if (rst) begin
      can_pop_q <= '0;
    end else begin
      can_pop_q <= can_pop & ~head_change;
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
      desc_after_one <= '0;
      desc_after_two <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        logic [CountW+1:0] taken;
        taken = (CountW + 2)'(count[s]) + (CountW + 2)'(pushing[s]) +
            (CountW + 2)'(push_early_hot[s]) +
            (CountW + 2)'(push_valid && push_sid[SidIdxW-1:0] == SidIdxW'(s)) +
            (CountW + 2)'(InFlight);
        desc_avail[s] <= taken < (CountW + 2)'(PerSession + 1);
        desc_after_one[s] <= taken < (CountW + 2)'(PerSession);
        desc_after_two[s] <= taken < (CountW + 2)'(PerSession - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring edges
  // ---------------------------------------------------------------------------

  // The ring tail is where a session's ring space ends. It is the acknowledged
  // point when that point is the end of the last committed segment, and
  // otherwise the acknowledged point less the largest segment, because the
  // segment that holds it must keep its whole ring space for a resend. It
  // never moves back. An acknowledgment takes a fixed path to the edge,
  // whatever number of segments it frees, and the descriptors drain behind it.
  localparam seq_t TailReserve = SeqW'((MaxMss > MaxFirePayload) ? MaxMss : MaxFirePayload);

  seq_t tail[Sessions];
  seq_t last_end[Sessions];
  logic [Sessions-1:0] edge_dirty;
  logic [Sessions-1:0] refresh_pick;
  logic refresh_any;
  logic [Sessions-1:0] hold_q;

  // Stage 1: the acknowledgment, or a refresh of a session whose edge waits
  logic u1_valid;
  logic u1_ack;
  logic [Sessions-1:0] u1_hot;
  logic [SidIdxW-1:0] u1_sid;
  seq_t u1_una;

  // Pick refreshes on the registered holds. A refresh that meets a new hold
  // is stopped before its edge leaves and waits again.
  assign refresh_any  = |(edge_dirty & ~hold_q);
  assign refresh_pick = first_one(edge_dirty & ~hold_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_q <= '0;
    end else begin
      hold_q <= rd_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      u1_valid <= 1'b0;
      u1_ack   <= 1'b0;
      u1_hot   <= '0;
    end else begin
      u1_valid <= una_valid || refresh_any;
      u1_ack   <= una_valid;
      for (int s = 0; s < Sessions; s++) begin
        u1_hot[s] <= una_valid ? una_sid[SidIdxW-1:0] == SidIdxW'(s) : refresh_pick[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    u1_sid <= una_valid ? una_sid[SidIdxW-1:0] : encode(refresh_pick);
    u1_una <= una_seq;
  end

  // Stage 2: read the session's tail, last end and ring size
  logic u2_valid;
  logic u2_ack;
  logic [Sessions-1:0] u2_hot;
  logic [SidIdxW-1:0] u2_sid;
  seq_t u2_una;
  seq_t u2_less;
  seq_t u2_tail;
  seq_t u2_last;
  seq_t u2_mask;
  logic u2_forward;
  logic u3_valid;
  logic [SidIdxW-1:0] u3_sid;
  seq_t u3_tail;

  always_ff @(posedge clk) begin
    if (rst) begin
      u2_valid <= 1'b0;
    end else begin
      u2_valid <= u1_valid && !(|(u1_hot & resetting));
    end
  end

  always_ff @(posedge clk) begin
    seq_t tail_pick;
    seq_t last_pick;
    seq_t mask_pick;
    tail_pick = '0;
    last_pick = '0;
    mask_pick = '0;
    for (int s = 0; s < Sessions; s++) begin
      tail_pick = tail_pick | (u1_hot[s] ? tail[s] : '0);
      last_pick = last_pick | (u1_hot[s] ? last_end[s] : '0);
      mask_pick = mask_pick | (u1_hot[s] ? SeqW'(ring_mask[s]) : '0);
    end
    u2_ack <= u1_ack;
    u2_hot <= u1_hot;
    u2_sid <= u1_sid;
    u2_una <= u1_una;
    u2_less <= u1_una - TailReserve;
    u2_tail <= tail_pick;
    u2_last <= last_pick;
    u2_mask <= mask_pick;
    // The stage ahead writes this session's tail in this cycle
    u2_forward <= u2_valid && u2_sid == u1_sid;
  end

  // Stage 3: the new tail
  seq_t tail_now;
  seq_t tail_next;
  seq_t less_gap;
  logic [Sessions-1:0] u3_hot;
  seq_t u3_mask;

  // An ACK at the end of the last segment registered is on a segment
  // boundary. One past it may cover a segment whose push is still on its way.
  assign tail_now = (u2_forward && u3_valid) ? u3_tail : u2_tail;
  assign less_gap = u2_less - tail_now;
  assign tail_next = !u2_ack ? tail_now : (u2_una == u2_last) ? u2_una :
      !less_gap[SeqW-1] ? u2_less : tail_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      u3_valid <= 1'b0;
    end else begin
      u3_valid <= u2_valid && !(|(u2_hot & resetting));
    end
  end

  always_ff @(posedge clk) begin
    u3_hot  <= u2_hot;
    u3_sid  <= u2_sid;
    u3_tail <= tail_next;
    u3_mask <= u2_mask;
  end

  // Write the tail at once, so only the next operation needs the forward
  logic [Sessions-1:0] tail_write;

  assign tail_write = (u2_valid && !(|(u2_hot & resetting))) ? u2_hot : '0;

  // Stage 4: the edge, one ring size past the tail. The ring size is a power
  // of two, so the edge is the tail with the bits above the mask incremented,
  // which needs an incrementer instead of an adder. A session with a resend
  // read outstanding keeps its old edge and is refreshed when the read ends.
  logic u3_held;
  logic edge_out;

  assign u3_held = |(u3_hot & rd_hold);

  always_ff @(posedge clk) begin
    if (rst) begin
      edge_out <= 1'b0;
    end else begin
      edge_out <= u3_valid && !(|(u3_hot & resetting)) && !u3_held;
    end
  end

  always_ff @(posedge clk) begin
    edge_sid <= sid_t'(u3_sid);
    edge_seq <= (((u3_tail | u3_mask) + 1'b1) & ~u3_mask) | (u3_tail & u3_mask);
  end

  assign edge_valid = edge_out && !resetting[edge_sid[SidIdxW-1:0]];

  always_ff @(posedge clk) begin
    if (rst) begin
      edge_dirty <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        if (resetting[s] || (u3_valid && u3_hot[s] && rd_hold[s])) begin
          edge_dirty[s] <= 1'b1;
        end else if (!una_valid && refresh_pick[s]) begin
          edge_dirty[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sessions; s++) begin
      if (resetting[s]) begin
        tail[s] <= reset_una_q;
        last_end[s] <= reset_una_q;
      end else begin
        if (tail_write[s]) begin
          tail[s] <= tail_next;
        end
        if (pushing[s]) begin
          last_end[s] <= push_desc_q[DescW-1-:SeqW];
        end
      end
    end
  end
endmodule
