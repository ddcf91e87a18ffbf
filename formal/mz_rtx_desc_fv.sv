// Ring edge proof harness

module mz_rtx_desc_fv
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic reset_valid,
    input sid_t reset_sid,
    input seq_t reset_una,
    input logic push_valid,
    input sid_t push_sid,
    input logic [15:0] push_len,
    input logic una_valid,
    input sid_t una_sid,
    input logic [15:0] una_step,
    input logic [1:0][4:0] ring_log2,
    input logic read_valid,
    input sid_t read_sid,
    input logic [1:0] read_done
);
  // One session keeps the run short; the pick and pop are per session
  localparam int unsigned Sessions = 1;
  // desc_avail keeps a queue to two descriptors at the formal size
  localparam int unsigned RefDepth = 3;
  localparam int unsigned MinLog2 = 12;
  localparam int unsigned MaxLog2 = 30;
  // Short segments and steps keep the solver fast and change no ordering
  localparam int unsigned MaxLength = 15;

  // Reset in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst);
    end
  end

  // Rings of 4 KiB to 1 GiB, fixed for the run
  logic [Sessions-1:0][DdrAddrW-1:0] ring_mask;
  logic [Sessions-1:0][4:0] ring_log2_q;

  always_ff @(posedge clk) begin
    ring_log2_q <= ring_log2;
  end

  always_comb begin
    for (int s = 0; s < Sessions; s++) begin
      ring_mask[s] = (DdrAddrW'(1) << ring_log2[s]) - 1'b1;
      assume (ring_log2[s] >= 5'(MinLog2) && ring_log2[s] <= 5'(MaxLog2));
      if (!first_cycle) begin
        assume (ring_log2[s] == ring_log2_q[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference segments per session: contiguous from snd_nxt, oldest first
  // ---------------------------------------------------------------------------

  seq_t ref_nxt[Sessions];
  seq_t ref_una[Sessions];
  seq_t ref_start[Sessions][RefDepth];
  seq_t ref_end[Sessions][RefDepth];
  logic [2:0] ref_count[Sessions];
  seq_t ref_floor[Sessions];
  seq_t push_seq;
  seq_t una_seq;
  logic [Sessions-1:0] desc_avail;
  logic [Sessions-1:0] desc_after_one;
  logic [Sessions-1:0] desc_after_two;

  assign push_seq = ref_nxt[push_sid[0]];
  assign una_seq  = ref_una[una_sid[0]] + 32'(una_step);

  // Commits carry payload, respect desc_avail and go to installed sessions;
  // acknowledgments move forward and never pass snd_nxt. Nothing meets an
  // install of its session in that cycle or the next.
  logic reset_q;
  sid_t reset_sid_q;
  logic [Sessions-1:0] installed;

  always_ff @(posedge clk) begin
    reset_q <= reset_valid && !rst;
    reset_sid_q <= reset_sid;
    if (rst) begin
      installed <= '0;
    end else if (reset_valid && 32'(reset_sid) < Sessions) begin
      installed[reset_sid[0]] <= 1'b1;
    end
  end

  always_comb begin
    assume (!(reset_valid && push_valid && reset_sid == push_sid));
    assume (!(reset_valid && una_valid && reset_sid == una_sid));
    assume (!(reset_q && push_valid && reset_sid_q == push_sid));
    assume (!(reset_q && una_valid && reset_sid_q == una_sid));
    assume (!(reset_q && read_valid && reset_sid_q == read_sid));
    // Sequence numbers start near the wrap, which is where serial order breaks first
    if (reset_valid) begin
      assume (32'(reset_sid) < Sessions);
      assume (reset_una[31:10] == '0 || reset_una[31:10] == '1);
    end
    if (push_valid) begin
      assume (32'(push_sid) < Sessions && desc_avail[push_sid[0]] && installed[push_sid[0]]);
      assume (push_len >= 16'd1 && push_len <= 16'(MaxLength));
    end
    if (una_valid) begin
      assume (32'(una_sid) < Sessions && una_step <= 16'(2 * MaxLength) && installed[una_sid[0]]);
      assume ($signed(ref_nxt[una_sid[0]] - una_seq) >= 0);
    end
  end

  // The oldest segment that an ACK leaves unfinished, or snd_una
  always_comb begin
    for (int s = 0; s < Sessions; s++) begin
      ref_floor[s] = (ref_count[s] != '0) ? ref_start[s][0] : ref_una[s];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < Sessions; s++) begin
        ref_count[s] <= '0;
        ref_nxt[s]   <= '0;
        ref_una[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        logic [2:0] count;
        seq_t starts[RefDepth+1];
        seq_t ends[RefDepth+1];
        seq_t una;
        count = ref_count[s];
        una   = ref_una[s];
        for (int i = 0; i < RefDepth; i++) begin
          starts[i] = ref_start[s][i];
          ends[i]   = ref_end[s][i];
        end
        starts[RefDepth] = '0;
        ends[RefDepth]   = '0;
        if (reset_valid && reset_sid[0] == 1'(s)) begin
          count = '0;
          una   = reset_una;
          ref_nxt[s] <= reset_una;
        end
        if (push_valid && push_sid[0] == 1'(s)) begin
          starts[count] = push_seq;
          ends[count] = push_seq + 32'(push_len);
          count = count + 1'b1;
          ref_nxt[s] <= push_seq + 32'(push_len);
        end
        if (una_valid && una_sid[0] == 1'(s)) begin
          una = una_seq;
        end
        // Drop the segments now wholly acknowledged
        for (int k = 0; k < RefDepth; k++) begin
          if (count != '0 && $signed(una - ends[0]) >= 0) begin
            for (int i = 0; i < RefDepth; i++) begin
              starts[i] = starts[i+1];
              ends[i]   = ends[i+1];
            end
            count = count - 1'b1;
          end
        end
        ref_count[s] <= count;
        ref_una[s]   <= una;
        for (int i = 0; i < RefDepth; i++) begin
          ref_start[s][i] <= starts[i];
          ref_end[s][i]   <= ends[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Resend reads as the reader takes them: the settled head, held until done
  // ---------------------------------------------------------------------------

  logic [Sessions-1:0] head_valid;
  seq_t head_seq[Sessions];
  logic [15:0] head_len[Sessions];
  logic [15:0] head_sum[Sessions];
  seq_t acked[Sessions];
  logic [Sessions-1:0] head_settling;
  logic [Sessions-1:0] rd_hold;
  logic [Sessions-1:0] read_out;
  seq_t read_seq[Sessions];
  logic read_take;

  assign read_take = read_valid && 32'(read_sid) < Sessions && installed[read_sid[0]] &&
      head_valid[read_sid[0]] &&
      !head_settling[read_sid[0]] && !read_out[read_sid[0]] &&
      !(reset_valid && reset_sid == read_sid);

  always_ff @(posedge clk) begin
    if (rst) begin
      read_out <= '0;
      rd_hold  <= '0;
    end else begin
      for (int s = 0; s < Sessions; s++) begin
        if (read_take && read_sid[0] == 1'(s)) begin
          read_out[s] <= 1'b1;
          read_seq[s] <= head_seq[s];
        end else if (read_out[s] && rd_hold[s] && read_done[s]) begin
          read_out[s] <= 1'b0;
        end
      end
      rd_hold <= read_out & ~(rd_hold & read_done);
      for (int s = 0; s < Sessions; s++) begin
        if (read_take && read_sid[0] == 1'(s)) begin
          rd_hold[s] <= 1'b1;
        end
      end
    end
  end

  // A session is installed again only with no read outstanding
  always_comb begin
    if (reset_valid && 32'(reset_sid) < Sessions) begin
      assume (!read_out[reset_sid[0]]);
    end
  end

  logic edge_valid;
  sid_t edge_sid;
  seq_t edge_seq;

  mz_rtx_desc #(
      .Sessions(Sessions)
  ) u_desc (
      .clk(clk),
      .rst(rst),
      .reset_valid(reset_valid),
      .reset_sid(reset_sid),
      .reset_una(reset_una),
      .ring_mask(ring_mask),
      .push_valid(push_valid),
      .push_sid(push_sid),
      .push_seq(push_seq),
      .push_len(push_len),
      .push_sum(16'd0),
      .una_valid(una_valid),
      .una_sid(una_sid),
      .una_seq(una_seq),
      .rd_hold(rd_hold),
      .desc_avail(desc_avail),
      .desc_after_one(desc_after_one),
      .desc_after_two(desc_after_two),
      .head_valid(head_valid),
      .head_seq(head_seq),
      .head_len(head_len),
      .head_sum(head_sum),
      .acked(acked),
      .head_settling(head_settling),
      .edge_valid(edge_valid),
      .edge_sid(edge_sid),
      .edge_seq(edge_seq)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // The edge is the floor of the stage before it plus the ring size, so the
  // properties are stated on the floor, where the ring size drops out
  logic floor_valid;
  logic [0:0] floor_sid;
  seq_t floor_seq;
  seq_t floor_gap;
  seq_t read_gap;

  assign floor_valid = u_desc.u3_valid && !(|(u_desc.u3_hot & u_desc.resetting)) && !u_desc.u3_held;
  assign floor_sid = u_desc.u3_sid[0];
  assign floor_seq = u_desc.u3_tail;
  assign floor_gap = floor_seq - ref_floor[floor_sid];
  assign read_gap = floor_seq - read_seq[floor_sid];

  // No floor passes the first byte of the oldest segment not wholly acknowledged
  a_edge_floor :
  assert property (@(posedge clk) rst || !floor_valid || $signed(floor_gap) <= 0);

  // While a resend read is out, no floor passes its first byte
  a_edge_hold :
  assert property (@(posedge clk) rst || !floor_valid || !read_out[floor_sid] || $signed(
      read_gap
  ) <= 0);

  // Room after further pushes implies room after fewer
  a_desc_after :
  assert property (@(posedge clk) rst || ((desc_after_two & ~desc_after_one) == '0 &&
                                          (desc_after_one & ~desc_avail) == '0));

  // The head names the oldest segment whenever a read may take it
  a_head_oldest :
  assert property (@(posedge clk) rst || !read_take ||
                   head_seq[read_sid[0]] == ref_floor[read_sid[0]]);

`ifdef MZ_FV_COVER
  // Reach of the bounded run
  seq_t read_una;
  seq_t read_head;

  assign read_una  = ref_una[read_sid[0]];
  assign read_head = head_seq[read_sid[0]];

  c_edge_during_read :
  cover property (@(posedge clk) !rst && floor_valid && read_out[floor_sid]);

  // A floor formed while the read's segment is already acknowledged
  c_hold_after_ack :
  cover property (@(posedge clk) !rst && floor_valid && read_out[floor_sid] && floor_gap != read_gap);

  c_partial_read :
  cover property (@(posedge clk) !rst && read_take && read_una != read_head);
`endif
endmodule
