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
  logic [7:0] ring_log2[CfgSessions];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] floor_bytes[CfgSessions];
  logic [31:0] cwnd[CfgSessions];
  logic [CfgSessions-1:0] cwnd_dirty;
  logic edge_pending;
  sid_t edge_sid;
  logic [SessIdxW-1:0] dirty_first;
  logic dirty_any;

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
      ring_log2[inst_sid] <= w7.ring_log2;
      floor_bytes[inst_sid] <= 32'(w0.cwnd_floor) * 32'(w0.mss);
    end
  end

  // Receive-side mirror and window edges
  always_ff @(posedge clk) begin
    // The ring manager moves the edge once the acknowledged segments are freed
    if (ring_edge_valid && !(inst_valid && inst_sid == ring_edge_sid)) begin
      ring_edge[ring_edge_sid] <= ring_edge_seq;
    end

    if (inst_valid) begin
      snd_una[inst_sid]   <= w2.snd_nxt;
      peer_wnd[inst_sid]  <= 32'(w3.peer_wnd) << w0.peer_wscale;
      rcv_nxt[inst_sid]   <= w3.rcv_nxt;
      ts_recent[inst_sid] <= w1.ts_recent;
      wnd_edge[inst_sid]  <= w2.snd_nxt + (32'(w3.peer_wnd) << w0.peer_wscale);
      ring_edge[inst_sid] <= w2.snd_nxt + (32'd1 << w7.ring_log2[4:0]);
    end else if (ackupd.valid && !ackupd.rst) begin
      // A window update can come without new data acknowledged
      rcv_nxt[ackupd.sid]   <= ackupd.rcv_nxt;
      ts_recent[ackupd.sid] <= ackupd.ts_recent;
      snd_una[ackupd.sid]   <= ackupd.snd_una;
      peer_wnd[ackupd.sid]  <= ackupd.peer_wnd;
      wnd_edge[ackupd.sid]  <= ackupd.snd_una + ackupd.peer_wnd;
    end
  end

  // Congestion window from the timers, never below the floor
  always_ff @(posedge clk) begin
    if (inst_valid) begin
      cwnd[inst_sid] <= 32'(w0.mss) * 32'(InitCwndSegs);
    end
    if (cwnd_valid) begin
      cwnd[cwnd_sid] <= cwnd_value;
    end
    if (edge_pending) begin
      cwnd_edge[edge_sid] <= snd_una[edge_sid] +
          ((cwnd[edge_sid] > floor_bytes[edge_sid]) ? cwnd[edge_sid] : floor_bytes[edge_sid]);
    end
  end

  // Recompute one cwnd edge a cycle, after its inputs have settled
  always_ff @(posedge clk) begin
    if (rst) begin
      cwnd_dirty <= '0;
      edge_pending <= 1'b0;
      edge_sid <= '0;
    end else begin
      edge_pending <= dirty_any;
      edge_sid <= sid_t'(dirty_first);
      for (int s = 0; s < CfgSessions; s++) begin
        if (dirty_any && dirty_first == SessIdxW'(s)) begin
          cwnd_dirty[s] <= 1'b0;
        end
        if ((inst_valid && inst_sid == sid_t'(s)) || (cwnd_valid && cwnd_sid == sid_t'(s)) ||
            (ackupd.valid && ackupd.una_valid && ackupd.sid == sid_t'(s))) begin
          cwnd_dirty[s] <= 1'b1;
        end
      end
    end
  end
endmodule
