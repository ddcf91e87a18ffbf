// Session table

module mz_sess_table
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic inst_valid,
    input sid_t inst_sid,
    input logic [CmdMaxWords-1:0][AxiDataW-1:0] inst_words,

    input logic hdr_re,
    input sid_t hdr_raddr,
    output sess_hdr_t hdr_rdata,

    input sess_state_e state[CfgSessions],
    mz_ackupd_if.dst ackupd,

    input logic cwnd_valid,
    input sid_t cwnd_sid,
    input logic [31:0] cwnd_value,

    // Ring edges from the ring manager
    input logic ring_edge_valid,
    input sid_t ring_edge_sid,
    input seq_t ring_edge_seq,

    output mode_e mode[CfgSessions],
    output logic [15:0] mss[CfgSessions],
    output logic [3:0] peer_wscale[CfgSessions],
    output seq_t snd_una[CfgSessions],
    output logic [31:0] peer_wnd[CfgSessions],
    output seq_t rcv_nxt[CfgSessions],
    output logic [31:0] ts_recent[CfgSessions],
    output seq_t wnd_edge[CfgSessions],
    output seq_t cwnd_edge[CfgSessions],
    output seq_t ring_edge[CfgSessions]
);
  localparam int unsigned HdrW = $bits(sess_hdr_t);
  localparam int unsigned SessIdxW = $clog2(CfgSessions);

  cmd_install_w0_t w0;
  cmd_install_w1_t w1;
  cmd_install_w2_t w2;
  cmd_install_w3_t w3;
  cmd_install_w6_t w6;
  cmd_install_w7_t w7;
  sess_hdr_t hdr_wdata;
  logic [HdrW-1:0] hdr_rword;

  // Ring sizes, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] ring_size[CfgSessions];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] floor_bytes[CfgSessions];
  logic [31:0] cwnd[CfgSessions];
  logic [CfgSessions-1:0] cwnd_dirty;
  logic [SessIdxW-1:0] dirty_first;
  logic dirty_any;

  // Install values that need arithmetic, written a cycle after the install
  logic setup_valid;
  sid_t setup_sid;
  seq_t setup_nxt;
  logic [31:0] setup_wnd;
  logic [31:0] setup_ring;
  logic [31:0] setup_floor;
  logic [23:0] setup_floor_lo;
  logic [23:0] setup_floor_hi;

  // Receive facts, registered on entry
  logic ack_valid;
  logic ack_rcv_valid;
  sid_t ack_sid;
  logic ack_una_valid;
  seq_t ack_una;
  logic [31:0] ack_wnd;
  seq_t ack_rcv_nxt;
  logic [31:0] ack_ts_recent;

  // cwnd edge: the session picked, then its operands, then the sum
  logic edge_pick_valid;
  sid_t edge_pick_sid;
  logic edge_sum_valid;
  sid_t edge_sum_sid;
  seq_t edge_una;
  logic [31:0] edge_window;

  assign w0 = cmd_install_w0_t'(inst_words[0]);
  assign w1 = cmd_install_w1_t'(inst_words[1]);
  assign w2 = cmd_install_w2_t'(inst_words[2]);
  assign w3 = cmd_install_w3_t'(inst_words[3]);
  assign w6 = cmd_install_w6_t'(inst_words[6]);
  assign w7 = cmd_install_w7_t'(inst_words[7]);

  // Pack the header fields of an install
  always_comb begin
    hdr_wdata = '0;
    hdr_wdata.mode = w0.mode;
    hdr_wdata.dst_mac = w1.dst_mac;
    hdr_wdata.src_mac = w1.src_mac;
    hdr_wdata.vlan_en = w0.vlan_en;
    hdr_wdata.vlan_tci = w0.vlan_tci;
    hdr_wdata.src_ip = w2.src_ip;
    hdr_wdata.dst_ip = w2.dst_ip;
    hdr_wdata.ip_ttl = w7.ip_ttl;
    hdr_wdata.ip_tos = w7.ip_tos;
    hdr_wdata.src_port = w2.src_port;
    hdr_wdata.dst_port = w2.dst_port;
    hdr_wdata.ts_en = w0.ts_en;
    hdr_wdata.wnd = w3.rcv_wnd;
    hdr_wdata.ts_offset = w6.ts_offset;
  end

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(HdrW)
  ) u_hdr_ram (
      .clk(clk),
      .we(inst_valid),
      .waddr(SessIdxW'(inst_sid)),
      .wdata(hdr_wdata),
      .re(hdr_re),
      .raddr(SessIdxW'(hdr_raddr)),
      .rdata(hdr_rword)
  );

  assign hdr_rdata = sess_hdr_t'(hdr_rword);

  // Find the next session whose cwnd edge is stale
  always_comb begin
    dirty_any   = 1'b0;
    dirty_first = '0;
    for (int s = CfgSessions - 1; s >= 0; s--) begin
      if (cwnd_dirty[s]) begin
        dirty_any   = 1'b1;
        dirty_first = SessIdxW'(s);
      end
    end
  end

  // Install fields
  always_ff @(posedge clk) begin
    if (inst_valid) begin
      mode[inst_sid] <= w0.mode;
      mss[inst_sid] <= w0.mss;
      peer_wscale[inst_sid] <= w0.peer_wscale;
    end
  end

  // Register the install values that need a shift or a product
  always_ff @(posedge clk) begin
    if (rst) begin
      setup_valid <= 1'b0;
    end else begin
      setup_valid <= inst_valid;
    end
    setup_sid <= inst_sid;
    setup_nxt <= w2.snd_nxt;
    setup_wnd <= 32'(w3.peer_wnd) << w0.peer_wscale;
    setup_ring <= 32'd1 << w7.ring_log2[4:0];
    setup_floor_lo <= 24'(w0.cwnd_floor) * 24'(w0.mss[7:0]);
    setup_floor_hi <= 24'(w0.cwnd_floor) * 24'(w0.mss[15:8]);
  end

  // Split the floor product in two halves of the mss, added after the register
  assign setup_floor = 32'(setup_floor_lo) + (32'(setup_floor_hi) << 8);

  // Register the receive facts. A session that has stopped keeps the facts of
  // its stop for the HANDBACK event, while its frame on the wire finishes. The
  // receive path can still deliver payload for a few cycles after the stop,
  // and rcv_nxt follows every delivery so that HANDBACK counts it. A free
  // session takes no facts, so a late segment of a handed-back connection never
  // meets the install that reuses its session, in the install's cycle or the
  // setup cycle after it.
  always_ff @(posedge clk) begin
    if (rst) begin
      ack_valid <= 1'b0;
      ack_rcv_valid <= 1'b0;
    end else begin
      ack_valid <= ackupd.valid && !ackupd.rst && state[ackupd.sid] != SESS_STOP &&
          state[ackupd.sid] != SESS_FREE;
      ack_rcv_valid <= ackupd.valid && !ackupd.rst && state[ackupd.sid] != SESS_FREE &&
          (state[ackupd.sid] != SESS_STOP || ackupd.data_in_order);
    end
    ack_sid <= ackupd.sid;
    ack_una_valid <= ackupd.una_valid;
    ack_una <= ackupd.snd_una;
    ack_wnd <= ackupd.peer_wnd;
    ack_rcv_nxt <= ackupd.rcv_nxt;
    ack_ts_recent <= ackupd.ts_recent;
  end

  // Receive-side mirror and window edges. An install and an ACK of another
  // session in the same cycle are both written, and for one session the install
  // is written last.
  always_ff @(posedge clk) begin
    if (ack_rcv_valid) begin
      rcv_nxt[ack_sid] <= ack_rcv_nxt;
    end
    // A window update can come without new data acknowledged
    if (ack_valid) begin
      ts_recent[ack_sid] <= ack_ts_recent;
      snd_una[ack_sid]   <= ack_una;
      peer_wnd[ack_sid]  <= ack_wnd;
    end
    if (inst_valid) begin
      snd_una[inst_sid]   <= w2.snd_nxt;
      peer_wnd[inst_sid]  <= 32'(w3.peer_wnd) << w0.peer_wscale;
      rcv_nxt[inst_sid]   <= w3.rcv_nxt;
      ts_recent[inst_sid] <= w1.ts_recent;
    end
  end

  always_ff @(posedge clk) begin
    // The ring manager moves the edge once the acknowledged segments are freed
    if (ring_edge_valid) begin
      ring_edge[ring_edge_sid] <= ring_edge_seq;
    end
    if (ack_valid) begin
      wnd_edge[ack_sid] <= ack_una + ack_wnd;
    end
    if (setup_valid) begin
      wnd_edge[setup_sid]    <= setup_nxt + setup_wnd;
      ring_edge[setup_sid]   <= setup_nxt + setup_ring;
      ring_size[setup_sid]   <= setup_ring;
      floor_bytes[setup_sid] <= setup_floor;
    end
  end

  // Congestion window from the timers, never below the floor
  always_ff @(posedge clk) begin
    if (cwnd_valid) begin
      cwnd[cwnd_sid] <= cwnd_value;
    end
    if (inst_valid) begin
      cwnd[inst_sid] <= 32'(w0.mss) * 32'(InitCwndSegs);
    end
    if (edge_sum_valid) begin
      cwnd_edge[edge_sum_sid] <= edge_una + edge_window;
    end
  end

  // Take the operands of the picked session
  always_ff @(posedge clk) begin
    edge_sum_sid <= edge_pick_sid;
    edge_una <= snd_una[edge_pick_sid];
    edge_window <= (cwnd[edge_pick_sid] > floor_bytes[edge_pick_sid]) ? cwnd[edge_pick_sid] :
        floor_bytes[edge_pick_sid];
  end

  // Recompute one cwnd edge a cycle, after its inputs have settled. A change of the
  // inputs while a sum is on its way marks the session again, so the last sum wins.
  always_ff @(posedge clk) begin
    if (rst) begin
      cwnd_dirty <= '0;
      edge_pick_valid <= 1'b0;
      edge_pick_sid <= '0;
      edge_sum_valid <= 1'b0;
    end else begin
      edge_pick_valid <= dirty_any;
      edge_pick_sid   <= sid_t'(dirty_first);
      edge_sum_valid  <= edge_pick_valid;
      for (int s = 0; s < CfgSessions; s++) begin
        if (dirty_any && dirty_first == SessIdxW'(s)) begin
          cwnd_dirty[s] <= 1'b0;
        end
        if ((setup_valid && setup_sid == sid_t'(s)) || (cwnd_valid && cwnd_sid == sid_t'(s)) ||
            (ack_valid && ack_una_valid && ack_sid == sid_t'(s))) begin
          cwnd_dirty[s] <= 1'b1;
        end
      end
    end
  end
endmodule
