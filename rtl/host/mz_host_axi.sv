// Command window slave

module mz_host_axi
  import mz_pkg::*;
#(
    localparam int unsigned WordAddrW = $clog2(CfgHostBufBytes / 16),
    localparam int unsigned StrbW = AxiDataW / 8
) (
    input logic clk,
    input logic rst,
    input logic accept_en,
    mz_axi_if.slv axi,

    // Command queue
    output logic cmdq_push,
    output logic [AxiDataW-1:0] cmdq_data,
    input logic cmdq_full,

    // Host transmit buffer
    output logic wr_valid,
    input logic wr_ready,
    output logic [WordAddrW-1:0] wr_addr,
    output logic [AxiDataW-1:0] wr_data,
    output logic [StrbW-1:0] wr_strb,
    output logic wr_discard,
    output logic wr_last,
    input logic wr_last_done,
    output logic rd_req,
    output logic [WordAddrW-1:0] rd_addr,
    input logic rd_gnt,
    input logic rd_valid,
    input logic [AxiDataW-1:0] rd_data
);
  localparam int unsigned BDepth = 4;
  localparam int unsigned BCountW = $clog2(BDepth + 1);
  localparam int unsigned RDepth = 4;
  localparam int unsigned RCountW = $clog2(RDepth + 1);
  localparam logic [2:0] FullSize = 3'($clog2(StrbW));
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [AxiAddrW-1:0] HbufEnd = WinHbufBase + AxiAddrW'(CfgHostBufBytes);

  typedef enum logic [1:0] {
    REGION_CMDQ = 2'd0,
    REGION_HBUF = 2'd1,
    REGION_BAD  = 2'd2
  } region_e;

  // Classify one beat address of a burst
  function automatic region_e region_of(input logic [AxiAddrW-1:0] addr, input logic burst_ok);
    if (!burst_ok) return REGION_BAD;
    if (addr < WinHbufBase) return REGION_CMDQ;
    if (addr < HbufEnd) return REGION_HBUF;
    return REGION_BAD;
  endfunction

  function automatic logic [AxiAddrW-1:0] next_addr(input logic [AxiAddrW-1:0] addr,
                                                    input logic [1:0] burst);
    return (burst == BurstFixed) ? addr : addr + AxiAddrW'(StrbW);
  endfunction

  // -------------------------------------------------------------------------
  // Write bursts
  // -------------------------------------------------------------------------

  logic aw_active;
  logic [AxiIdW-1:0] aw_id;
  logic [AxiAddrW-1:0] aw_addr;
  logic [1:0] aw_burst;
  logic aw_ok;
  logic aw_error;
  logic aw_used_hbuf;
  logic [7:0] aw_left;
  logic length_mismatch;
  logic [BCountW-1:0] bursts_open;

  region_e beat_region;
  logic beat_fire;
  logic beat_done;
  logic beat_to_hbuf;
  logic aw_take;

  // Register the write data channel on entry
  logic w_in_ready;
  logic w_valid;
  logic w_ready;
  logic w_last;
  logic [StrbW-1:0] w_strb;
  logic [AxiDataW-1:0] w_data;

  mz_skid #(
      .Width(1 + StrbW + AxiDataW)
  ) u_wskid (
      .clk(clk),
      .rst(rst),
      .in_valid(axi.wvalid && accept_en),
      .in_ready(w_in_ready),
      .in_data({axi.wlast, axi.wstrb, axi.wdata}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data({w_last, w_strb, w_data})
  );

  assign axi.wready   = w_in_ready && accept_en;
  assign beat_region  = region_of(aw_addr, aw_ok);
  assign beat_to_hbuf = (beat_region == REGION_HBUF) || (aw_used_hbuf && w_last);

  // Route each beat, holding it while its target is full
  always_comb begin
    if (!aw_active) begin
      w_ready = 1'b0;
    end else if (beat_to_hbuf) begin
      w_ready = wr_ready;
    end else if (beat_region == REGION_CMDQ) begin
      w_ready = !cmdq_full;
    end else begin
      w_ready = 1'b1;
    end
  end

  assign beat_fire = w_valid && w_ready;
  assign beat_done = beat_fire && w_last;
  assign length_mismatch = ((aw_left == 8'd0) != w_last);

  assign cmdq_push = beat_fire && !beat_to_hbuf && (beat_region == REGION_CMDQ);
  assign cmdq_data = w_data;

  assign wr_valid = aw_active && w_valid && beat_to_hbuf;
  assign wr_addr = WordAddrW'(aw_addr >> 4);
  assign wr_data = w_data;
  assign wr_strb = w_strb;
  assign wr_discard = (beat_region != REGION_HBUF);
  assign wr_last = w_last;

  // Take a new burst once the last beat of the current one is in
  assign axi.awready = accept_en && (!aw_active || beat_done) && (bursts_open < BCountW'(BDepth));
  assign aw_take = axi.awvalid && axi.awready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_active <= 1'b0;
    end else if (aw_take) begin
      aw_active <= 1'b1;
    end else if (beat_done) begin
      aw_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_id <= axi.awid;
      aw_addr <= axi.awaddr;
      aw_burst <= axi.awburst;
      aw_ok <= (axi.awsize == FullSize) && (axi.awburst == BurstFixed || axi.awburst == BurstIncr);
      aw_error <= 1'b0;
      aw_used_hbuf <= 1'b0;
      aw_left <= axi.awlen;
    end else if (beat_fire) begin
      aw_addr <= next_addr(aw_addr, aw_burst);
      aw_left <= aw_left - 8'd1;
      if (beat_region == REGION_BAD || length_mismatch) begin
        aw_error <= 1'b1;
      end
      if (beat_to_hbuf) begin
        aw_used_hbuf <= 1'b1;
      end
    end
  end

  // Responses leave in burst order; a burst that wrote the buffer waits for
  // its last beat to reach the RAM
  typedef struct packed {
    logic wait_hbuf;
    logic [1:0] resp;
    logic [AxiIdW-1:0] id;
  } bresp_t;

  localparam int unsigned BRespW = $bits(bresp_t);

  bresp_t b_push_entry;
  bresp_t b_head;
  logic b_empty;
  logic b_full;
  logic [BCountW-1:0] b_count;
  logic b_pop;
  logic [BCountW-1:0] hbuf_done_count;
  logic b_head_ready;

  always_comb begin
    b_push_entry.wait_hbuf = beat_to_hbuf;
    b_push_entry.resp = (aw_error || beat_region == REGION_BAD || length_mismatch) ? RespSlverr
        : RespOkay;
    b_push_entry.id = aw_id;
  end

  mz_fifo #(
      .Width(BRespW),
      .Depth(BDepth)
  ) u_bq (
      .clk  (clk),
      .rst  (rst),
      .push (beat_done),
      .wdata(b_push_entry),
      .pop  (b_pop),
      .rdata(b_head),
      .empty(b_empty),
      .full (b_full),
      .count(b_count)
  );

  assign b_head_ready = !b_empty && (!b_head.wait_hbuf || hbuf_done_count != '0);
  assign b_pop = axi.bvalid && axi.bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      hbuf_done_count <= '0;
      bursts_open <= '0;
    end else begin
      hbuf_done_count <= hbuf_done_count + BCountW'(wr_last_done)
          - BCountW'(b_pop && b_head.wait_hbuf);
      bursts_open <= bursts_open + BCountW'(aw_take) - BCountW'(b_pop);
    end
  end

  assign axi.bvalid = b_head_ready;
  assign axi.bid = b_head.id;
  assign axi.bresp = b_head.resp;

  // -------------------------------------------------------------------------
  // Read bursts
  // -------------------------------------------------------------------------

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    logic last;
    logic [AxiIdW-1:0] id;
  } rbeat_t;

  localparam int unsigned RBeatW = $bits(rbeat_t);
  localparam int unsigned Latency = HbufReadLatency;

  logic ar_active;
  logic [AxiIdW-1:0] ar_id;
  logic [AxiAddrW-1:0] ar_addr;
  logic [1:0] ar_burst;
  logic ar_ok;
  logic [7:0] ar_left;
  region_e read_region;
  logic read_issue;
  logic read_last;
  logic [RCountW-1:0] r_count;
  logic [RCountW-1:0] inflight;

  // Beats in flight, aligned with the buffer latency
  logic [Latency-1:0] pipe_valid;
  logic [Latency-1:0] pipe_error;
  logic [Latency-1:0] pipe_last;
  logic [Latency-1:0][AxiIdW-1:0] pipe_id;

  assign read_region = region_of(ar_addr, ar_ok);
  assign read_last   = (ar_left == 8'd0);

  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < Latency; stage++) begin
      inflight = inflight + RCountW'(pipe_valid[stage]);
    end
  end

  // Issue a beat only when the R buffer has room for every beat in flight
  logic read_room;

  assign read_room = (r_count + inflight) < RCountW'(RDepth);
  assign rd_req = ar_active && read_room && (read_region == REGION_HBUF);
  assign rd_addr = WordAddrW'(ar_addr >> 4);
  assign read_issue = ar_active && read_room && ((read_region != REGION_HBUF) || rd_gnt);

  assign axi.arready = accept_en && (!ar_active || (read_issue && read_last));

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_active <= 1'b0;
    end else if (axi.arvalid && axi.arready) begin
      ar_active <= 1'b1;
    end else if (read_issue && read_last) begin
      ar_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.arvalid && axi.arready) begin
      ar_id <= axi.arid;
      ar_addr <= axi.araddr;
      ar_burst <= axi.arburst;
      ar_left <= axi.arlen;
      ar_ok <= (axi.arsize == FullSize) && (axi.arburst == BurstFixed || axi.arburst == BurstIncr);
    end else if (read_issue) begin
      ar_addr <= next_addr(ar_addr, ar_burst);
      ar_left <= ar_left - 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[Latency-2:0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_error <= {pipe_error[Latency-2:0], read_region != REGION_HBUF};
    pipe_last <= {pipe_last[Latency-2:0], read_last};
    pipe_id <= {pipe_id[Latency-2:0], ar_id};
  end

  // Buffer data, or an error beat, into the R channel
  rbeat_t r_push_entry;
  rbeat_t r_head;
  logic   r_empty;
  logic   r_full;
  logic   r_push;

  assign r_push = pipe_valid[Latency-1];

  always_comb begin
    r_push_entry.data = rd_valid ? rd_data : '0;
    r_push_entry.resp = pipe_error[Latency-1] ? RespSlverr : RespOkay;
    r_push_entry.last = pipe_last[Latency-1];
    r_push_entry.id   = pipe_id[Latency-1];
  end

  mz_fifo #(
      .Width(RBeatW),
      .Depth(RDepth)
  ) u_rq (
      .clk  (clk),
      .rst  (rst),
      .push (r_push),
      .wdata(r_push_entry),
      .pop  (axi.rvalid && axi.rready),
      .rdata(r_head),
      .empty(r_empty),
      .full (r_full),
      .count(r_count)
  );

  assign axi.rvalid = !r_empty;
  assign axi.rdata = r_head.data;
  assign axi.rresp = r_head.resp;
  assign axi.rlast = r_head.last;
  assign axi.rid = r_head.id;

  // Occupancy is bounded by bursts_open and read_room instead
  logic unused_flags;

  assign unused_flags = ^{b_full, b_count, r_full};
endmodule
