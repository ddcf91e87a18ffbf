// Receive frame parser

module mz_rx_parse
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // Registered MAC beats
    input logic beat_valid,
    input logic beat_first,
    input logic beat_last,
    input logic beat_user,
    input logic [MacDataW-1:0] beat_data,
    input logic [MacDataW/8-1:0] beat_keep,

    // Checksum and option windows, one per beat of the frame
    output logic win_valid,
    output logic win_first,
    output logic win_last,
    output logic [1:0][MacDataW-1:0] ip_sum_win,
    output logic ip_sum_vlan,
    output logic [MacDataW/8-1:0] ip_sum_keep,
    output logic [MacDataW-1:0] tcp_sum_win,
    output logic [MacDataW/8-1:0] tcp_sum_keep,
    output logic [18:0] pseudo_sum,
    output logic opt_valid,
    output logic [OptWinW-1:0] opt_index,
    output logic [MacDataW-1:0] opt_win,
    output logic [5:0] tcp_hdr_len,

    // Four-tuple lookup
    output logic   key_valid,
    output tuple_t key,

    // Header fields, the cycle after the last window
    output logic rec_valid,
    output rx_frame_t rec
);
  localparam logic [BeatIdxW-1:0] BeatIdxMax = '1;

  // Held beat, the low half of every window
  logic held_valid;
  logic held_last;
  logic [47:0] held_top;
  logic [BeatIdxW-1:0] held_idx;
  logic [BeatIdxW-1:0] beat_idx;
  logic flush;

  assign beat_idx = beat_first ? '0 : ((held_idx == BeatIdxMax) ? held_idx : held_idx + 1'b1);
  assign flush = held_valid && held_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= 1'b0;
      held_last  <= 1'b0;
    end else if (beat_valid) begin
      held_valid <= 1'b1;
      held_last  <= beat_last;
    end else if (flush) begin
      held_valid <= 1'b0;
      held_last  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      held_top <= beat_data[63:16];
      held_idx <= beat_idx;
    end
  end

  // Window of the held beat and the next one of its frame
  logic [47:0] next_low;
  logic [BeatIdxW-1:0] win_idx;

  assign win_valid = flush || (beat_valid && !beat_first);
  assign win_last  = flush;
  assign win_first = (held_idx == '0);
  assign win_idx   = held_idx;
  assign next_low  = flush ? '0 : beat_data[47:0];

  // Ethernet fields from beats 1 and 2
  logic vlan;
  logic vlan_next;
  logic [15:0] ether_outer;
  logic [15:0] ether_inner;
  logic [FrameLenW-1:0] frame_bytes;
  logic frame_user;

  always_comb begin
    vlan_next = vlan;
    if (beat_first) begin
      vlan_next = 1'b0;
    end else if (beat_idx == BeatIdxW'(1)) begin
      vlan_next = (be16(beat_data[47:32]) == EtherVlan);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      vlan <= 1'b0;
      ether_outer <= '0;
      ether_inner <= '0;
    end else if (beat_valid) begin
      vlan <= vlan_next;
      if (beat_first) begin
        ether_outer <= '0;
        ether_inner <= '0;
      end else if (beat_idx == BeatIdxW'(1)) begin
        ether_outer <= be16(beat_data[47:32]);
      end else if (beat_idx == BeatIdxW'(2)) begin
        ether_inner <= be16(beat_data[15:0]);
      end
    end
  end

  // Count the bytes at the last beat
  logic [3:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int lane = 0; lane < MacDataW / 8; lane++) begin
      keep_count = keep_count + 4'(beat_keep[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_last) begin
      frame_bytes <= FrameLenW'({beat_idx, 3'b000}) + FrameLenW'(keep_count);
      frame_user  <= beat_user;
    end
  end

  // IP header windows
  logic [BeatIdxW-1:0] ip_base;
  logic [MacDataW-1:0] ip_win;
  logic ip_at0;
  logic ip_at1;
  logic ip_at2;
  logic ip_inside;
  logic [3:0] ihl;
  logic [3:0] ip_version;
  logic [15:0] total_len;
  logic fragment;
  logic [7:0] protocol;
  logic [31:0] src_ip;
  logic [31:0] dst_ip;
  logic [5:0] ihl_bytes;
  logic [2:0] ip_rel;

  // Place the next window in the IP header as its beat is held, so the
  // checksum lanes come from registers
  assign ip_base = vlan_next ? BeatIdxW'(2) : BeatIdxW'(1);

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      ip_inside <= (beat_idx >= ip_base) && (beat_idx < ip_base + BeatIdxW'(8));
      ip_rel <= 3'(beat_idx - ip_base);
    end
  end

  assign ip_win = realign(held_top, next_low, !vlan);
  assign ip_at0 = win_valid && ip_inside && (ip_rel == 3'd0);
  assign ip_at1 = win_valid && ip_inside && (ip_rel == 3'd1);
  assign ip_at2 = win_valid && ip_inside && (ip_rel == 3'd2);
  assign ihl_bytes = {ihl, 2'b00};

  always_ff @(posedge clk) begin
    if (rst) begin
      ihl <= '0;
      ip_version <= '0;
      total_len <= '0;
      fragment <= 1'b0;
      protocol <= '0;
    end else if (beat_valid && beat_first) begin
      ihl <= '0;
      ip_version <= '0;
      total_len <= '0;
      fragment <= 1'b0;
      protocol <= '0;
    end else begin
      if (ip_at0) begin
        ip_version <= ip_win[7:4];
        ihl <= ip_win[3:0];
        total_len <= be16(ip_win[31:16]);
        fragment <= ip_win[53] || (ip_win[52:48] != '0) || (ip_win[63:56] != '0);
      end
      if (ip_at1) begin
        protocol <= ip_win[15:8];
        src_ip   <= be32(ip_win[63:32]);
      end
      if (ip_at2) begin
        dst_ip <= be32(ip_win[31:0]);
      end
    end
  end

  // Mark the lanes of each window inside the IP header. The checksum unit
  // gets the window in both alignments and picks one after its adders.
  assign ip_sum_win[0] = realign(held_top, next_low, 1'b1);
  assign ip_sum_win[1] = realign(held_top, next_low, 1'b0);
  assign ip_sum_vlan   = vlan;

  always_comb begin
    for (int lane = 0; lane < MacDataW / 8; lane++) begin
      ip_sum_keep[lane] = ip_inside && ((ip_rel == 3'd0) || (6'({ip_rel, 3'(lane)}) < ihl_bytes));
    end
  end

  // TCP windows, starting ihl words after the IP header
  logic [4:0] tcp_quad;
  logic [15:0] tcp_len;
  logic [MacDataW-1:0] tcp_win;
  logic tcp_here;
  logic tcp_at0;
  logic tcp_started;
  logic [OptWinW-1:0] tcp_index;
  logic [15:0] tcp_left;
  logic [15:0] tcp_left_now;

  // The TCP header starts 4 * tcp_quad + 2 bytes into the frame. Register the
  // sum, which is needed two windows after ihl at the earliest.
  always_ff @(posedge clk) begin
    tcp_quad <= (vlan ? 5'd4 : 5'd3) + 5'(ihl);
  end

  assign tcp_win = realign(held_top, next_low, tcp_quad[0]);
  assign tcp_here = (win_idx == BeatIdxW'(tcp_quad[4:1])) && (ihl != '0);
  assign tcp_at0 = win_valid && tcp_here;
  assign tcp_left_now = tcp_here ? tcp_len : tcp_left;

  always_ff @(posedge clk) begin
    tcp_len <= total_len - 16'(ihl_bytes);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tcp_started <= 1'b0;
      tcp_index <= '0;
      tcp_left <= '0;
    end else if (win_valid) begin
      if (win_last) begin
        tcp_started <= 1'b0;
        tcp_index <= '0;
        tcp_left <= '0;
      end else if (tcp_at0 || tcp_started) begin
        tcp_started <= 1'b1;
        tcp_index <= (tcp_at0 || tcp_index == '1) ? (tcp_at0 ? OptWinW'(1) : tcp_index)
            : tcp_index + 1'b1;
        tcp_left <= (tcp_left_now > 16'd8) ? tcp_left_now - 16'd8 : '0;
      end
    end
  end

  // Mark the lanes of each window inside the TCP length. The checksum unit
  // masks with them after its adders. The marks leave out win_valid, which
  // arrives late, because that unit adds only valid windows.
  logic tcp_inside;

  assign tcp_inside  = tcp_here || tcp_started;
  assign tcp_sum_win = tcp_win;

  always_comb begin
    for (int lane = 0; lane < MacDataW / 8; lane++) begin
      tcp_sum_keep[lane] = tcp_inside && (tcp_left_now > 16'(lane));
    end
  end

  // TCP header fields
  logic tcp_at1;
  seq_t seq;
  seq_t ack;
  logic [3:0] doff;
  logic [7:0] flags;
  logic [15:0] window;

  assign tcp_at1 = win_valid && tcp_started && (tcp_index == OptWinW'(1));

  always_ff @(posedge clk) begin
    if (rst) begin
      doff  <= '0;
      flags <= '0;
    end else if (beat_valid && beat_first) begin
      doff  <= '0;
      flags <= '0;
    end else begin
      if (tcp_at1) begin
        doff  <= tcp_win[39:36];
        flags <= tcp_win[47:40];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tcp_at0) begin
      seq <= be32(tcp_win[63:32]);
    end
    if (tcp_at1) begin
      ack <= be32(tcp_win[31:0]);
      window <= be16(tcp_win[63:48]);
    end
  end

  // Option windows from TCP offset 16 on
  assign opt_valid = win_valid && tcp_started && !tcp_at0;
  assign opt_index = tcp_index;
  assign opt_win = tcp_win;
  assign tcp_hdr_len = {doff, 2'b00};

  // Pseudo-header sum of the addresses, protocol and TCP length
  always_ff @(posedge clk) begin
    pseudo_sum <= 19'(src_ip[31:16]) + 19'(src_ip[15:0]) + 19'(dst_ip[31:16]) + 19'(dst_ip[15:0])
        + 19'(ProtoTcp) + 19'(tcp_len);
  end

  // Look the tuple up as soon as the ports are seen
  logic [31:0] dst_ip_now;

  assign dst_ip_now = ip_at2 ? be32(ip_win[31:0]) : dst_ip;

  always_ff @(posedge clk) begin
    if (rst) begin
      key_valid <= 1'b0;
    end else begin
      key_valid <= tcp_at0;
    end
  end

  always_ff @(posedge clk) begin
    if (tcp_at0) begin
      key.local_ip <= dst_ip_now;
      key.peer_ip <= src_ip;
      key.local_port <= be16(tcp_win[31:16]);
      key.peer_port <= be16(tcp_win[15:0]);
    end
  end

  // Record the header fields at the last window
  always_ff @(posedge clk) begin
    if (rst) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= flush;
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      rec.user <= frame_user;
      rec.bytes <= frame_bytes;
      rec.vlan <= vlan;
      rec.is_ipv4 <= vlan ? (ether_inner == EtherIpv4) : (ether_outer == EtherIpv4);
      rec.ip_version <= ip_version;
      rec.ihl <= ihl;
      rec.total_len <= total_len;
      rec.fragment <= fragment;
      rec.protocol <= protocol;
      rec.tcp_len <= tcp_len;
      rec.doff <= doff;
      rec.flags <= flags;
      rec.seq <= seq;
      rec.ack <= ack;
      rec.window <= window;
    end
  end
endmodule
