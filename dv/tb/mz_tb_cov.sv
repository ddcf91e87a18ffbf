// Cover points at the engine's ports

module mz_tb_cov
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [EvtDataW-1:0] evt_tdata,
    input logic evt_tlast,
    input logic evt_tvalid,
    input logic evt_tready,
    input logic tx_tlast,
    input logic tx_tuser,
    input logic tx_tvalid,
    input logic tx_tready
);
  localparam int unsigned ChecksumBeat = 6;

  // Find the first beat of each event
  logic evt_take;
  logic evt_first;
  logic evt_head;
  evt_refused_t refused;
  evt_handback_b0_t handback;

  assign evt_take = evt_tvalid && evt_tready;
  assign evt_head = evt_take && evt_first;
  assign refused  = evt_refused_t'(evt_tdata);
  assign handback = evt_handback_b0_t'(evt_tdata);

  always_ff @(posedge clk) begin
    if (rst) begin
      evt_first <= 1'b1;
    end else if (evt_take) begin
      evt_first <= evt_tlast;
    end
  end

  logic refused_head;
  logic handback_head;

  assign refused_head  = evt_head && refused.etype == EVT_REFUSED;
  assign handback_head = evt_head && handback.etype == EVT_HANDBACK;

  // Every REFUSED reason
  c_refused_peer_window :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_PEER_WINDOW);
  c_refused_cwnd :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_CWND);
  c_refused_ring :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_RING);
  c_refused_rate :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_RATE);
  c_refused_kill :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_KILL);
  c_refused_session :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_SESSION);
  c_refused_stale :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_STALE);
  c_refused_queue_full :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_QUEUE_FULL);
  c_refused_desc :
  cover property (@(posedge clk) disable iff (rst) refused_head && refused.reason == RSN_DESC);

  // Every HANDBACK reason
  c_handback_host :
  cover property (@(posedge clk) disable iff (rst) handback_head && handback.reason == HB_HOST);
  c_handback_rst :
  cover property (@(posedge clk) disable iff (rst) handback_head && handback.reason == HB_RST);
  c_handback_fin :
  cover property (@(posedge clk) disable iff (rst) handback_head && handback.reason == HB_FIN);
  c_handback_retries :
  cover property (@(posedge clk) disable iff (rst) handback_head && handback.reason == HB_RETRIES);
  c_handback_keepalive :
  cover property (@(posedge clk) disable iff (rst) handback_head && handback.reason == HB_KEEPALIVE);
  c_handback_ddr_error :
  cover property (@(posedge clk) disable iff (rst) handback_head && handback.reason == HB_DDR_ERROR);
  c_handback_drain_limit :
  cover property (@(posedge clk) disable iff (rst)
    handback_head && handback.reason == HB_DRAIN_LIMIT);

  // Count the beats of each frame on the MAC port
  logic tx_take;
  logic [7:0] tx_beat;

  assign tx_take = tx_tvalid && tx_tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_beat <= '0;
    end else if (tx_take) begin
      tx_beat <= tx_tlast ? '0 : (tx_beat == '1 ? tx_beat : tx_beat + 1'b1);
    end
  end

  logic tx_abort;

  assign tx_abort = tx_take && tx_tlast && tx_tuser;

  // Aborts at each beat up to the checksum beat
  c_abort_beat0 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'd0);
  c_abort_beat1 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'd1);
  c_abort_beat2 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'd2);
  c_abort_beat3 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'd3);
  c_abort_beat4 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'd4);
  c_abort_beat5 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'd5);
  c_abort_beat6 :
  cover property (@(posedge clk) disable iff (rst) tx_abort && tx_beat == 8'(ChecksumBeat));
endmodule
