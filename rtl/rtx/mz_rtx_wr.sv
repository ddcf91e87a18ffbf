// Ring writer: burst planning, write data and write responses

module mz_rtx_wr
  import mz_pkg::*;
#(
    parameter int unsigned Sessions = CfgSessions,
    parameter int unsigned MaxOutstanding = 16
) (
    input logic clk,
    input logic rst,

    // Segment heads
    input logic hdr_valid,
    output logic hdr_ready,
    input sid_t hdr_sid,
    input seq_t hdr_seq,
    input logic [15:0] hdr_len,

    // Packed lines
    input logic line_valid,
    output logic line_ready,
    input logic [DdrDataW-1:0] line_data,
    input logic [DdrDataW/8-1:0] line_strb,

    // Ring placement per session
    input logic [Sessions-1:0][DdrAddrW-1:0] ring_base,
    input logic [Sessions-1:0][DdrAddrW-1:0] ring_mask,

    // DDR write channels
    output logic [DdrIdW-1:0] awid,
    output logic [DdrAddrW-1:0] awaddr,
    output logic [7:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic awvalid,
    input logic awready,
    output logic [DdrDataW-1:0] wdata,
    output logic [DdrDataW/8-1:0] wstrb,
    output logic wlast,
    output logic wvalid,
    input logic wready,
    input logic [DdrIdW-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    output logic bready,

    // Written-through sequence, every response, and errors
    output logic wt_valid,
    output sid_t wt_sid,
    output seq_t wt_seq,
    output logic resp_valid,
    output logic err_valid,
    output sid_t err_sid
);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PlanW = 9;
  localparam int unsigned TrackW = SidW + SeqW;
  localparam int unsigned OutW = $clog2(MaxOutstanding + 1);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'b100;

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_BURST,
    PLAN_WAIT
  } plan_state_e;

  plan_state_e plan_state;
  sid_t seg_sid;
  seq_t seg_seq;
  logic [15:0] seg_left;
  logic [DdrAddrW-1:0] seg_off;
  logic [DdrAddrW-1:0] seg_base;
  logic [DdrAddrW-1:0] seg_mask;

  logic [12:0] to_page;
  logic [15:0] take_bytes;
  logic [15:0] take_q;
  logic [7:0] last_line;
  logic [7:0] burst_len;
  logic [OutW-1:0] outstanding;
  logic aw_fire;
  logic b_fire;

  logic plan_full;
  logic plan_empty;
  logic [PlanW-1:0] plan_lines;
  logic [PlanW-1:0] w_count;
  logic w_fire;

  logic track_full;
  logic track_empty;
  logic [TrackW-1:0] track_rdata;
  logic [DdrAddrW-1:0] next_off;
  seq_t burst_end;

  // Size the next burst: up to the 4 KiB page or the segment end
  assign to_page = 13'(PageBytes) - {1'b0, seg_off[11:0]};
  assign take_bytes = ({3'b000, to_page} < seg_left) ? {3'b000, to_page} : seg_left;

  // Size the burst for both takes and pick after the compare. A burst to the
  // page end has 256 - seg_off[11:4] lines, so its length needs no adder.
  assign last_line = 8'((17'(seg_off[3:0]) + 17'(seg_left) - 17'd1) >> 4);
  assign burst_len = ({3'b000, to_page} < seg_left) ? ~seg_off[11:4] : last_line;
  // Step the offset by carry select, because a 40-bit ripple add leaves the
  // cursor short of slack
  logic [16:0] off_low;
  logic [DdrAddrW-17:0] off_high_carry;

  assign off_low = 17'(seg_off[15:0]) + 17'(take_q);
  assign off_high_carry = seg_off[DdrAddrW-1:16] + 1'b1;
  assign next_off = {off_low[16] ? off_high_carry : seg_off[DdrAddrW-1:16], off_low[15:0]} &
      seg_mask;
  assign burst_end = seg_seq + SeqW'(take_q);

  assign hdr_ready = (plan_state == PLAN_IDLE);
  assign aw_fire = awvalid && awready;
  assign b_fire = bvalid && bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      plan_state <= PLAN_IDLE;
      awvalid <= 1'b0;
      seg_left <= 16'd0;
    end else begin
      case (plan_state)
        PLAN_IDLE: begin
          if (hdr_valid) begin
            plan_state <= PLAN_BURST;
            seg_left   <= hdr_len;
          end
        end
        PLAN_BURST: begin
          if (outstanding < OutW'(MaxOutstanding) && !plan_full && !track_full) begin
            awvalid <= 1'b1;
            plan_state <= PLAN_WAIT;
          end
        end
        PLAN_WAIT: begin
          if (aw_fire) begin
            awvalid <= 1'b0;
            seg_left <= seg_left - take_q;
            plan_state <= (seg_left == take_q) ? PLAN_IDLE : PLAN_BURST;
          end
        end
        default: plan_state <= PLAN_IDLE;
      endcase
    end
  end

  // Segment cursor
  always_ff @(posedge clk) begin
    if (plan_state == PLAN_IDLE && hdr_valid) begin
      seg_sid  <= hdr_sid;
      seg_seq  <= hdr_seq;
      seg_base <= ring_base[hdr_sid];
      seg_mask <= ring_mask[hdr_sid];
      seg_off  <= DdrAddrW'(hdr_seq) & ring_mask[hdr_sid];
    end else if (plan_state == PLAN_BURST) begin
      awaddr <= seg_base | {seg_off[DdrAddrW-1:4], 4'h0};
      awlen  <= burst_len;
      take_q <= take_bytes;
    end else if (aw_fire) begin
      seg_off <= next_off;
      seg_seq <= burst_end;
    end
  end

  assign awid = '0;
  assign awsize = Size16;
  assign awburst = BurstIncr;

  // Outstanding bursts
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutW'(aw_fire) - OutW'(b_fire);
    end
  end

  // Plan of lines per accepted burst, for wlast
  mz_fifo #(
      .Width(PlanW),
      .Depth(MaxOutstanding)
  ) u_plan (
      .clk  (clk),
      .rst  (rst),
      .push (aw_fire),
      .wdata(8'(awlen) + PlanW'(1)),
      .pop  (w_fire && wlast),
      .rdata(plan_lines),
      .empty(plan_empty),
      .full (plan_full),
      .count()
  );

  assign wvalid = line_valid && !plan_empty;
  assign line_ready = wready && !plan_empty;
  assign wdata = line_data;
  assign wstrb = line_strb;
  assign wlast = (w_count == plan_lines - 1'b1);
  assign w_fire = wvalid && wready;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_count <= '0;
    end else if (w_fire) begin
      w_count <= wlast ? '0 : w_count + 1'b1;
    end
  end

  // Responses in order, one ID
  mz_fifo #(
      .Width(TrackW),
      .Depth(MaxOutstanding)
  ) u_track (
      .clk  (clk),
      .rst  (rst),
      .push (aw_fire),
      .wdata({seg_sid, burst_end}),
      .pop  (b_fire),
      .rdata(track_rdata),
      .empty(track_empty),
      .full (track_full),
      .count()
  );

  assign bready = !track_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      wt_valid   <= 1'b0;
      resp_valid <= 1'b0;
      err_valid  <= 1'b0;
    end else begin
      wt_valid   <= b_fire && (bresp == 2'b00);
      resp_valid <= b_fire;
      err_valid  <= b_fire && (bresp != 2'b00);
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      {wt_sid, wt_seq} <= track_rdata;
      err_sid <= track_rdata[TrackW-1-:SidW];
    end
  end
endmodule
