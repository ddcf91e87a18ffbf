// Ring write addressing proof harness

module mz_rtx_wr_fv
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic hdr_valid,
    input sid_t hdr_sid,
    input seq_t hdr_seq,
    input logic [15:0] hdr_len,
    input logic line_valid,
    input logic [CfgSessions-1:0][DdrAddrW-1:0] ring_base,
    input logic [CfgSessions-1:0][4:0] ring_log2,
    input logic awready,
    input logic wready,
    input logic [1:0] bresp,
    input logic bvalid
);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MinLog2 = 12;
  localparam int unsigned MaxLog2 = 30;
  localparam int unsigned MaxSegment = 1518;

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

  // Rings of 4 KiB to 1 GiB, each base aligned to its size
  logic [CfgSessions-1:0][DdrAddrW-1:0] ring_mask;

  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      ring_mask[s] = (DdrAddrW'(1) << ring_log2[s]) - 1'b1;
      assume (ring_log2[s] >= 5'(MinLog2) && ring_log2[s] <= 5'(MaxLog2));
      assume ((ring_base[s] & ring_mask[s]) == '0);
    end
  end

  // Segment heads from the write FIFO, held until taken
  logic hdr_ready;
  logic hold_hdr;
  logic [SidW+SeqW+16-1:0] hdr_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_hdr <= 1'b0;
    end else begin
      hold_hdr <= hdr_valid && !hdr_ready;
    end
    hdr_q <= {hdr_sid, hdr_seq, hdr_len};
  end

  always_comb begin
    if (hdr_valid) begin
      assume (32'(hdr_sid) < CfgSessions);
      assume (hdr_len >= 16'd1 && hdr_len <= 16'(MaxSegment));
    end
    if (hold_hdr) begin
      assume (hdr_valid && hdr_q == {hdr_sid, hdr_seq, hdr_len});
    end
  end

  logic line_ready;
  logic [DdrIdW-1:0] awid;
  logic [DdrAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic [DdrDataW-1:0] wdata;
  logic [DdrDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic wt_valid;
  sid_t wt_sid;
  seq_t wt_seq;
  logic err_valid;
  sid_t err_sid;

  mz_rtx_wr #(
      .Sessions(CfgSessions)
  ) u_wr (
      .clk(clk),
      .rst(rst),
      .hdr_valid(hdr_valid),
      .hdr_ready(hdr_ready),
      .hdr_sid(hdr_sid),
      .hdr_seq(hdr_seq),
      .hdr_len(hdr_len),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line_data('0),
      .line_strb('1),
      .ring_base(ring_base),
      .ring_mask(ring_mask),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid('0),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .wt_valid(wt_valid),
      .wt_sid(wt_sid),
      .wt_seq(wt_seq),
      .resp_valid(),
      .err_valid(err_valid),
      .err_sid(err_sid)
  );

  // Reference placement of the segment being written
  logic seg_open;
  sid_t ref_sid;
  seq_t ref_seq;
  logic [15:0] ref_left;
  logic [DdrAddrW-1:0] ref_base;
  logic [DdrAddrW-1:0] ref_mask;
  logic aw_fire;
  logic [DdrAddrW-1:0] burst_off;
  logic [DdrAddrW-1:0] burst_bytes;
  logic [DdrAddrW-1:0] seq_off;

  assign aw_fire = awvalid && awready;
  assign burst_off = awaddr & ref_mask;
  assign burst_bytes = DdrAddrW'({awlen, 4'h0}) + DdrAddrW'(16);
  assign seq_off = DdrAddrW'(ref_seq) & ref_mask;

  always_ff @(posedge clk) begin
    if (rst) begin
      seg_open <= 1'b0;
    end else if (hdr_valid && hdr_ready) begin
      seg_open <= 1'b1;
      ref_sid  <= hdr_sid;
      ref_seq  <= hdr_seq;
      ref_left <= hdr_len;
      ref_base <= ring_base[hdr_sid[1:0]];
      ref_mask <= ring_mask[hdr_sid[1:0]];
    end else if (aw_fire) begin
      ref_seq  <= ref_seq + 32'(u_wr.take_q);
      ref_left <= ref_left - u_wr.take_q;
      seg_open <= (ref_left != u_wr.take_q);
    end
  end

  // Every burst lies in its session's ring
  a_burst_in_ring :
  assert property (@(posedge clk) rst || !aw_fire || (awaddr & ~ref_mask) == ref_base);

  // Byte seq of a segment goes to ring_base + (seq mod ring size)
  a_burst_at_seq :
  assert property (@(posedge clk) rst || !aw_fire || burst_off == {seq_off[DdrAddrW-1:4], 4'h0});

  // A burst covers its bytes and never runs past the ring end or a 4 KiB page
  a_burst_covers :
  assert property (@(posedge clk) rst || !aw_fire ||
                   (DdrAddrW'(seq_off[3:0]) + DdrAddrW'(u_wr.take_q) <= burst_bytes &&
                    burst_bytes < DdrAddrW'(u_wr.take_q) + DdrAddrW'(seq_off[3:0]) + 16));

  a_burst_ring_end :
  assert property (@(posedge clk) rst || !aw_fire || burst_off + burst_bytes <= ref_mask + 1'b1);

  a_burst_page :
  assert property (@(posedge clk) rst || !aw_fire ||
                   DdrAddrW'(awaddr[11:0]) + burst_bytes <= DdrAddrW'(PageBytes));

  // A segment's bursts cover exactly its length
  a_burst_in_segment :
  assert property (@(posedge clk) rst || !aw_fire || (seg_open && u_wr.take_q != '0 &&
                                                       u_wr.take_q <= ref_left));

  // Cursor invariants that carry the induction
  a_cursor_state :
  assert property (@(posedge clk) rst || (seg_open == (u_wr.plan_state != 2'd0)));

  a_cursor_place :
  assert property (@(posedge clk) rst || !seg_open ||
                   (u_wr.seg_off == seq_off && u_wr.seg_seq == ref_seq &&
                    u_wr.seg_left == ref_left && u_wr.seg_base == ref_base &&
                    u_wr.seg_mask == ref_mask && u_wr.seg_sid == ref_sid));

  a_cursor_ring :
  assert property (@(posedge clk) rst || !seg_open ||
                   ((ref_base & ref_mask) == '0 && ref_mask[11:0] == 12'hfff &&
                    ((ref_mask + 1'b1) & ref_mask) == '0 && ref_mask < (DdrAddrW'(1) << MaxLog2) &&
                    ref_left != '0));

  a_cursor_aw :
  assert property (@(posedge clk) rst || (awvalid == (u_wr.plan_state == 2'd2)));

  a_cursor_take :
  assert property (@(posedge clk) rst || u_wr.plan_state != 2'd2 || u_wr.take_q == u_wr.take_bytes);

  a_cursor_addr :
  assert property (@(posedge clk) rst || u_wr.plan_state != 2'd2 ||
                   (awvalid && awaddr == (ref_base | {seq_off[DdrAddrW-1:4], 4'h0}) &&
                    awlen == 8'(9'((17'(u_wr.seg_off[3:0]) + 17'(u_wr.take_bytes) + 17'd15) >> 4) -
                                1'b1)));

`ifdef MZ_FV_COVER
  // Reach of the proof
  c_wrap :
  cover property (@(posedge clk) !rst && aw_fire && burst_off + burst_bytes == ref_mask + 1'b1);

  c_page_split :
  cover property (@(posedge clk) !rst && aw_fire && seg_open && ref_left != u_wr.take_q);
`endif
endmodule
