// Segment descriptor queues, one per session

// Each head descriptor is also held in flops, so a resend and the
// acknowledgment drain never wait on the RAM. The drain frees at most one
// descriptor per cycle; a cumulative ACK over many segments takes that many
// cycles, during which desc_avail stays conservative.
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

    output logic [Sessions-1:0] desc_avail,
    output logic [Sessions-1:0] head_valid,
    output seq_t head_seq[Sessions],
    output logic [15:0] head_len[Sessions],
    output logic [15:0] head_sum[Sessions],
    output seq_t acked[Sessions],
    // The head is about to be freed or loaded, so it may not name the oldest segment
    output logic [Sessions-1:0] head_settling
);
  localparam int unsigned SidIdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned IdxW = (PerSession > 1) ? $clog2(PerSession) : 1;
  localparam int unsigned CountW = $clog2(PerSession + 1);
  localparam int unsigned DescW = SeqW + SeqW + 16 + 16;
  localparam int unsigned Depth = Sessions * PerSession;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [IdxW-1:0] head_idx[Sessions];
  logic [IdxW-1:0] tail_idx[Sessions];
  logic [CountW-1:0] count[Sessions];
  seq_t una[Sessions];

  logic [Sessions-1:0] can_pop;
  logic [Sessions-1:0] can_pop_q;
  seq_t head_end[Sessions];
  logic pop_any;
  logic [SidIdxW-1:0] pop_sid;
  logic refill_valid;
  logic [SidIdxW-1:0] refill_sid;
  logic [DescW-1:0] ram_rdata;

  // A head is done when its end does not pass the acknowledged point. The
  // test is registered, so a head loaded in one cycle can pop two cycles later.
  for (genvar s = 0; s < Sessions; s++) begin : g_can_pop
    seq_t gap;
    assign gap = una[s] - head_end[s];
    assign can_pop[s] = head_valid[s] && !gap[SeqW-1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      can_pop_q <= '0;
    end else begin
      can_pop_q <= can_pop;
    end
  end

  always_comb begin
    pop_any = 1'b0;
    pop_sid = '0;
    for (int s = Sessions - 1; s >= 0; s--) begin
      if (can_pop_q[s] && head_valid[s]) begin
        pop_any = 1'b1;
        pop_sid = SidIdxW'(s);
      end
    end
  end

  mz_ram_1r1w #(
      .Depth(Depth),
      .Width(DescW)
  ) u_ram (
      .clk(clk),
      .we(push_valid),
      .waddr(AddrW'({push_sid[SidIdxW-1:0], tail_idx[push_sid[SidIdxW-1:0]]})),
      .wdata({push_seq + SeqW'(push_len), push_seq, push_len, push_sum}),
      .re(pop_any && count[pop_sid] > CountW'(1)),
      .raddr(AddrW'({pop_sid, head_idx[pop_sid] + 1'b1})),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      refill_valid <= 1'b0;
      head_valid   <= '0;
      for (int s = 0; s < Sessions; s++) begin
        head_idx[s] <= '0;
        tail_idx[s] <= '0;
        count[s] <= '0;
      end
    end else begin
      refill_valid <= pop_any && count[pop_sid] > CountW'(1);
      refill_sid   <= pop_sid;

      for (int s = 0; s < Sessions; s++) begin
        logic pushing;
        logic popping;
        pushing = push_valid && push_sid[SidIdxW-1:0] == SidIdxW'(s);
        popping = pop_any && pop_sid == SidIdxW'(s);

        if (reset_valid && reset_sid[SidIdxW-1:0] == SidIdxW'(s)) begin
          head_idx[s] <= '0;
          tail_idx[s] <= '0;
          count[s] <= '0;
          head_valid[s] <= 1'b0;
        end else begin
          if (pushing) begin
            tail_idx[s] <= tail_idx[s] + 1'b1;
          end
          if (popping) begin
            head_idx[s] <= head_idx[s] + 1'b1;
          end
          count[s] <= count[s] + CountW'(pushing) - CountW'(popping);

          // Load the head: a push into an empty queue, or the refill after a pop
          if (pushing && (count[s] == '0 || (popping && count[s] == CountW'(1)))) begin
            head_valid[s] <= 1'b1;
          end else if (popping) begin
            head_valid[s] <= 1'b0;
          end else if (refill_valid && refill_sid == SidIdxW'(s)) begin
            head_valid[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sessions; s++) begin
      if (push_valid && push_sid[SidIdxW-1:0] == SidIdxW'(s) &&
          (count[s] == '0 || (pop_any && pop_sid == SidIdxW'(s) && count[s] == CountW'(1)))) begin
        head_seq[s] <= push_seq;
        head_len[s] <= push_len;
        head_sum[s] <= push_sum;
        head_end[s] <= push_seq + SeqW'(push_len);
      end else if (refill_valid && refill_sid == SidIdxW'(s)) begin
        {head_end[s], head_seq[s], head_len[s], head_sum[s]} <= ram_rdata;
      end
    end
  end

  // Acknowledged point per session
  always_ff @(posedge clk) begin
    for (int s = 0; s < Sessions; s++) begin
      if (reset_valid && reset_sid[SidIdxW-1:0] == SidIdxW'(s)) begin
        una[s] <= reset_una;
      end else if (una_valid && una_sid[SidIdxW-1:0] == SidIdxW'(s)) begin
        una[s] <= una_seq;
      end
    end
  end

  assign acked = una;

  for (genvar s = 0; s < Sessions; s++) begin : g_settling
    assign head_settling[s] = can_pop[s] || can_pop_q[s] || (count[s] != '0 && !head_valid[s]);
  end

  // Leave room for the frames already issued
  always_ff @(posedge clk) begin
    if (rst) begin
      desc_avail <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        desc_avail[s] <= (count[s] + CountW'(InFlight)) < CountW'(PerSession + 1);
      end
    end
  end
endmodule
