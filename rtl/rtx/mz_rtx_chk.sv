// Ring manager checker

module mz_rtx_chk
  import mz_pkg::*;
#(
    parameter  int unsigned Slots = 2,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk,
    input logic rst,

    input logic ring_wr_valid,
    input logic ring_wr_ready,

    input logic awvalid,
    input logic awready,
    input logic [DdrAddrW-1:0] awaddr,
    input logic [7:0] awlen,
    input logic wvalid,
    input logic wready,
    input logic [DdrDataW-1:0] wdata,
    input logic [DdrDataW/8-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic arvalid,
    input logic arready,
    input logic [DdrAddrW-1:0] araddr,
    input logic [7:0] arlen,
    input logic rvalid,
    input logic rready,
    input logic rlast,

    input seq_t wt_gap,

    // Ring write placement
    input logic seg_take,
    input seq_t seg_seq,
    input logic [DdrAddrW-1:0] seg_base,
    input logic [DdrAddrW-1:0] seg_mask,
    input logic [15:0] burst_bytes,
    input logic rd_split,
    input logic [DdrAddrW-1:0] rd_next_off,

    // Resend slots
    input logic slot_alloc,
    input logic [SlotW-1:0] alloc_slot,
    input seq_t alloc_seq,
    input logic [15:0] alloc_len,
    input seq_t alloc_acked,
    input logic stream_last,
    input logic [SlotW-1:0] stream_slot,
    input logic offer,
    input logic [SlotW-1:0] offer_slot,
    input logic drop,
    input logic [3:0] drop_slot,
    input logic [Slots-1:0] slot_offered
);
  // Payload copies are never refused: the frame builder checked room first
  a_ring_wr_accepted :
  assert property (@(posedge clk) disable iff (rst) ring_wr_valid |-> ring_wr_ready)
  else $error("mz_rtx: ring write refused inside a frame");

  // AXI sources hold their requests
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("mz_rtx: AW changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("mz_rtx: W changed before wready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ))
  else $error("mz_rtx: AR changed before arready");

  // No burst crosses a 4 KiB boundary
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst)
      awvalid |-> ({1'b0, awaddr[11:4]} + {1'b0, awlen}) < 9'd256)
  else $error("mz_rtx: write burst crosses 4 KiB");

  a_ar_page :
  assert property (@(posedge clk) disable iff (rst)
      arvalid |-> ({1'b0, araddr[11:4]} + {1'b0, arlen}) < 9'd256)
  else $error("mz_rtx: read burst crosses 4 KiB");

  // A resend read starts only once DDR has acknowledged every write of it
  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> !wt_gap[SeqW-1])
  else $error("mz_rtx: resend read before its write response");

  // Track where the segment being written should land
  seq_t ring_seq;
  logic [DdrAddrW-1:0] ring_base;
  logic [DdrAddrW-1:0] ring_mask;
  logic [DdrAddrW-1:0] ring_off;
  logic [DdrAddrW-1:0] burst_span;

  always_ff @(posedge clk) begin
    if (seg_take) begin
      ring_seq  <= seg_seq;
      ring_base <= seg_base;
      ring_mask <= seg_mask;
    end else if (awvalid && awready) begin
      ring_seq <= ring_seq + 32'(burst_bytes);
    end
  end

  assign ring_off   = DdrAddrW'(ring_seq) & ring_mask;
  assign burst_span = DdrAddrW'({awlen, 4'h0}) + DdrAddrW'(16);

  // Byte seq of a segment goes to ring_base + (seq mod ring size)
  a_ring_in_ring :
  assert property (@(posedge clk) disable iff (rst)
      awvalid && awready |-> (awaddr & ~ring_mask) == ring_base)
  else $error("mz_rtx: write burst outside its ring");

  a_ring_at_seq :
  assert property (@(posedge clk) disable iff (rst)
      awvalid && awready |-> ((awaddr & ring_mask) >> 4) == (ring_off >> 4))
  else $error("mz_rtx: write burst away from its sequence number");

  a_ring_end :
  assert property (@(posedge clk) disable iff (rst)
      awvalid && awready |-> (awaddr & ring_mask) + burst_span <= ring_mask + 1'b1)
  else $error("mz_rtx: write burst runs past the ring end");

  // Count outstanding bursts in both directions
  logic [5:0] w_outstanding;
  logic [5:0] r_outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_outstanding <= '0;
      r_outstanding <= '0;
    end else begin
      w_outstanding <= w_outstanding + 6'(awvalid && awready) - 6'(bvalid && bready);
      r_outstanding <= r_outstanding + 6'(arvalid && arready) - 6'(rvalid && rready && rlast);
    end
  end

  a_w_limit :
  assert property (@(posedge clk) disable iff (rst) w_outstanding <= 6'd16)
  else $error("mz_rtx: more than 16 writes outstanding");

  a_r_limit :
  assert property (@(posedge clk) disable iff (rst) r_outstanding <= 6'd16)
  else $error("mz_rtx: more than 16 reads outstanding");

  // A resend read in two bursts, split at the ring end or at a 4 KiB boundary
  c_resend_ring_wrap :
  cover property (@(posedge clk) disable iff (rst) rd_split && rd_next_off == '0);
  c_resend_page_cross :
  cover property (@(posedge clk) disable iff (rst) rd_split && rd_next_off != '0);

  // A resend read takes the oldest segment that is not wholly acknowledged
  seq_t alloc_gap;

  assign alloc_gap = alloc_acked - alloc_seq - 32'(alloc_len);

  a_alloc_unacked :
  assert property (@(posedge clk) disable iff (rst) slot_alloc |-> alloc_gap[SeqW-1])
  else $error("mz_rtx: resend read of a segment wholly below snd_una");

  // Mark a slot whose every byte has left in a frame
  logic [Slots-1:0] streamed;

  always_ff @(posedge clk) begin
    if (rst) begin
      streamed <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (slot_alloc && alloc_slot == SlotW'(i)) begin
          streamed[i] <= 1'b0;
        end else if (stream_last && stream_slot == SlotW'(i)) begin
          streamed[i] <= 1'b1;
        end
      end
    end
  end

  // Only a frame cut before its last byte offers its slot again
  a_offer_once :
  assert property (@(posedge clk) disable iff (rst) offer |-> !streamed[offer_slot])
  else $error("mz_rtx: resend offered again after all of it was sent");

  // Only an offered resend that was never read can be dropped
  logic drop_known;

  assign drop_known = drop_slot < 4'(Slots) && slot_offered[drop_slot[SlotW-1:0]];

  a_drop_offered :
  assert property (@(posedge clk) disable iff (rst) drop |-> drop_known)
  else $error("mz_rtx: resend dropped from a slot that was not offered");
endmodule

bind mz_rtx mz_rtx_chk u_mz_rtx_chk (
    .clk(clk),
    .rst(rst),
    .ring_wr_valid(ring_wr.valid),
    .ring_wr_ready(ring_wr.ready),
    .awvalid(ddr.awvalid),
    .awready(ddr.awready),
    .awaddr(ddr.awaddr),
    .awlen(ddr.awlen),
    .wvalid(ddr.wvalid),
    .wready(ddr.wready),
    .wdata(ddr.wdata),
    .wstrb(ddr.wstrb),
    .wlast(ddr.wlast),
    .bvalid(ddr.bvalid),
    .bready(ddr.bready),
    .arvalid(ddr.arvalid),
    .arready(ddr.arready),
    .araddr(ddr.araddr),
    .arlen(ddr.arlen),
    .rvalid(ddr.rvalid),
    .rready(ddr.rready),
    .rlast(ddr.rlast),
    .wt_gap(u_rd.wt_gap),
    .seg_take(u_wr.hdr_valid && u_wr.hdr_ready),
    .seg_seq(u_wr.hdr_seq),
    .seg_base(u_wr.ring_base[u_wr.hdr_sid[SidIdxW-1:0]]),
    .seg_mask(u_wr.ring_mask[u_wr.hdr_sid[SidIdxW-1:0]]),
    .burst_bytes(u_wr.take_q),
    .rd_split(u_rd.ar_fire && u_rd.cur_left != u_rd.take_q),
    .rd_next_off((u_rd.cur_off + DdrAddrW'(u_rd.take_q)) & u_rd.cur_mask),
    .slot_alloc(u_rd.req_alloc),
    .alloc_slot(u_rd.free_slot),
    .alloc_seq(u_rd.req_seq),
    .alloc_len(u_rd.req_len),
    .alloc_acked(u_rd.acked[u_rd.req_sid[SidIdxW-1:0]]),
    .stream_last(u_rd.beat_fire && resend.last),
    .stream_slot(u_rd.out_slot),
    .offer(resend.rdy_valid && resend.rdy_ready),
    .offer_slot(u_rd.shown_slot),
    .drop(resend.drop_valid),
    .drop_slot(resend.drop_slot),
    .slot_offered(u_rd.busy & u_rd.rdy_sent & ~u_rd.reading & ~u_rd.dropped)
);
