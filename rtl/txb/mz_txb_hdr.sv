// Frame header and checksums for one job slot

module mz_txb_hdr
  import mz_pkg::*;
#(
    parameter int unsigned HdrBytes = 72
) (
    input logic clk,
    input logic rst,
    input logic load,
    input logic capture,
    input logic [47:0] dst_mac,
    input logic [47:0] src_mac,
    input logic vlan_en,
    input logic [15:0] vlan_tci,
    input logic [31:0] src_ip,
    input logic [31:0] dst_ip,
    input logic [7:0] ip_ttl,
    input logic [7:0] ip_tos,
    input logic [15:0] ip_id,
    input logic [15:0] src_port,
    input logic [15:0] dst_port,
    input seq_t seq,
    input seq_t ack,
    input logic [7:0] tcp_flags,
    input logic [15:0] wnd,
    input logic ts_en,
    input logic [31:0] tsval,
    input logic [31:0] tsecr,
    input logic [15:0] pay_len,
    input logic pay_sum_load,
    input logic pay_sum_write,
    input logic [15:0] pay_sum,
    input logic late_sum_load,
    input logic [15:0] late_sum,
    output logic [HdrBytes*8-1:0] hdr_bytes,
    output logic [6:0] hdr_len,
    output logic ip_ready,
    output logic tcp_ready
);
  localparam int unsigned EthLen = 14;
  localparam int unsigned VlanLen = 4;
  localparam int unsigned IpLen = 20;
  localparam int unsigned TcpLen = 20;
  localparam int unsigned TsOptLen = 12;
  localparam int unsigned TailBytes = 2 + IpLen + TcpLen + TsOptLen;
  localparam int unsigned PartW = 19;
  localparam int unsigned SumW = 21;
  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherVlan = 16'h8100;
  localparam logic [7:0] IpVerIhl = 8'h45;
  localparam logic [15:0] IpFlagsDf = 16'h4000;
  localparam logic [7:0] IpProtoTcp = 8'd6;
  localparam logic [15:0] TsOptHead0 = 16'h0101;
  localparam logic [15:0] TsOptHead1 = 16'h080a;

  // Ones' complement fold of a wide sum, end-around carry by carry select
  function automatic logic [15:0] fold_sum(input logic [SumW-1:0] sum);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain = {1'b0, sum[15:0]} + 17'(sum[SumW-1:16]);
    plus_one = sum[15:0] + 16'(sum[SumW-1:16]) + 16'd1;
    return plain[16] ? plus_one[15:0] : plain[15:0];
  endfunction

  // Ones' complement add of two 16-bit words. The end-around carry into each
  // bit is the generate of the whole ring of 16 bits below it, formed by a
  // cyclic prefix tree, so no carry ripples and no second add is needed.
  // All-propagate words give 0xffff, as the fold above does.
  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] gen;
    logic [15:0] prop;
    logic [15:0] half;
    logic [15:0] next_gen;
    logic [15:0] next_prop;
    half = a ^ b;
    gen  = a & b;
    prop = half;
    for (int span = 1; span < 16; span = span * 2) begin
      for (int i = 0; i < 16; i++) begin
        next_gen[i]  = gen[i] | (prop[i] & gen[(i+16-span)%16]);
        next_prop[i] = prop[i] & prop[(i+16-span)%16];
      end
      gen  = next_gen;
      prop = next_prop;
    end
    return half ^ {gen[14:0], gen[15]};
  endfunction

  // Captured job fields
  logic [47:0] dst_mac_q;
  logic [47:0] src_mac_q;
  logic vlan_en_q;
  logic [15:0] vlan_tci_q;
  logic [31:0] src_ip_q;
  logic [31:0] dst_ip_q;
  logic [7:0] ip_ttl_q;
  logic [7:0] ip_tos_q;
  logic [15:0] ip_id_q;
  logic [15:0] src_port_q;
  logic [15:0] dst_port_q;
  seq_t seq_q;
  seq_t ack_q;
  logic [7:0] tcp_flags_q;
  logic [15:0] wnd_q;
  logic ts_en_q;
  logic [31:0] tsval_q;
  logic [31:0] tsecr_q;
  logic [15:0] pay_len_q;
  logic [15:0] pay_sum_q;

  // Fields are captured while the slot is free and offered a job, and load
  // marks the one taken
  always_ff @(posedge clk) begin
    if (capture) begin
      dst_mac_q <= dst_mac;
      src_mac_q <= src_mac;
      vlan_en_q <= vlan_en;
      vlan_tci_q <= vlan_tci;
      src_ip_q <= src_ip;
      dst_ip_q <= dst_ip;
      ip_ttl_q <= ip_ttl;
      ip_tos_q <= ip_tos;
      ip_id_q <= ip_id;
      src_port_q <= src_port;
      dst_port_q <= dst_port;
      seq_q <= seq;
      ack_q <= ack;
      tcp_flags_q <= tcp_flags;
      wnd_q <= wnd;
      ts_en_q <= ts_en;
      tsval_q <= ts_en ? tsval : '0;
      tsecr_q <= ts_en ? tsecr : '0;
      pay_len_q <= pay_len;
    end
    if (pay_sum_write) begin
      pay_sum_q <= pay_sum;
    end
  end

  // Pipeline valid bits
  logic fields_valid;
  logic part_valid;
  logic sum_valid;
  logic hdr_sum_valid;
  logic pay_sum_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      fields_valid <= 1'b0;
      part_valid <= 1'b0;
      sum_valid <= 1'b0;
      hdr_sum_valid <= 1'b0;
      pay_sum_valid <= 1'b0;
      tcp_ready <= 1'b0;
    end else begin
      fields_valid <= load;
      part_valid <= fields_valid;
      sum_valid <= part_valid;
      hdr_sum_valid <= load ? 1'b0 : (hdr_sum_valid || sum_valid);
      pay_sum_valid <= pay_sum_load || (pay_sum_valid && !load);
      tcp_ready <= !load && hdr_sum_valid && (pay_sum_valid || late_sum_load);
    end
  end

  assign ip_ready = hdr_sum_valid;

  // Stage 1: lengths and partial sums
  logic [5:0] tcp_hdr_len;
  logic [15:0] ip_const;
  logic [15:0] tcp_const;
  logic [15:0] total_len_q;
  logic [PartW-1:0] ip_part_a;
  logic [PartW-1:0] ip_part_b;
  logic [PartW-1:0] ip_part_c;
  logic [PartW-1:0] tcp_part_a;
  logic [PartW-1:0] tcp_part_b;
  logic [PartW-1:0] tcp_part_c;
  logic [PartW-1:0] tcp_part_d;
  logic [PartW-1:0] tcp_part_e;

  assign tcp_hdr_len = ts_en_q ? 6'(TcpLen + TsOptLen) : 6'(TcpLen);
  assign ip_const = {IpVerIhl, 8'h00} + IpFlagsDf + 16'(IpProtoTcp) + 16'(IpLen) + 16'(tcp_hdr_len);
  assign tcp_const = 16'(IpProtoTcp) + 16'(tcp_hdr_len) + {tcp_hdr_len[5:2], 12'h000} +
      (ts_en_q ? TsOptHead0 + TsOptHead1 : 16'h0000);

  always_ff @(posedge clk) begin
    total_len_q <= 16'(IpLen) + 16'(tcp_hdr_len) + pay_len_q;
    ip_part_a <= PartW'(ip_tos_q) + PartW'(pay_len_q) + PartW'(ip_id_q);
    ip_part_b <= PartW'({ip_ttl_q, 8'h00}) + PartW'(src_ip_q[31:16]) + PartW'(src_ip_q[15:0]);
    ip_part_c <= PartW'(dst_ip_q[31:16]) + PartW'(dst_ip_q[15:0]) + PartW'(ip_const);
    tcp_part_a <= PartW'(src_ip_q[31:16]) + PartW'(src_ip_q[15:0]) + PartW'(dst_ip_q[31:16]) +
        PartW'(dst_ip_q[15:0]);
    tcp_part_b <= PartW'(pay_len_q) + PartW'(src_port_q) + PartW'(dst_port_q) + PartW'(tcp_const);
    tcp_part_c <= PartW'(seq_q[31:16]) + PartW'(seq_q[15:0]) + PartW'(ack_q[31:16]) +
        PartW'(ack_q[15:0]);
    tcp_part_d <= PartW'(tcp_flags_q) + PartW'(wnd_q) + PartW'(tsval_q[31:16]);
    tcp_part_e <= PartW'(tsval_q[15:0]) + PartW'(tsecr_q[31:16]) + PartW'(tsecr_q[15:0]);
  end

  // Stage 2: whole sums
  logic [SumW-1:0] ip_sum_q;
  logic [SumW-1:0] tcp_sum_q;

  always_ff @(posedge clk) begin
    ip_sum_q <= SumW'(ip_part_a) + SumW'(ip_part_b) + SumW'(ip_part_c);
    tcp_sum_q <= SumW'(tcp_part_a) + SumW'(tcp_part_b) + SumW'(tcp_part_c) + SumW'(tcp_part_d) +
        SumW'(tcp_part_e);
  end

  // Stage 3: fold, then add the payload sum. A late sum (template info or TLS
  // tag) is taken straight from the input in the cycle it loads, so that it
  // reaches the checksum beat a cycle sooner. Both checksums are formed and
  // kept whole, and the load picks one at the end, because it settles later
  // than the sum.
  logic [15:0] ip_csum_q;
  logic [15:0] tcp_hdr_sum_q;
  logic [15:0] tcp_csum_q;
  (* keep *)logic [15:0] csum_late;
  (* keep *)logic [15:0] csum_kept;

  assign csum_late = ~ones_add(tcp_hdr_sum_q, late_sum);
  assign csum_kept = ~ones_add(tcp_hdr_sum_q, pay_sum_q);

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      ip_csum_q <= ~fold_sum(ip_sum_q);
      tcp_hdr_sum_q <= fold_sum(tcp_sum_q);
    end
    tcp_csum_q <= late_sum_load ? csum_late : csum_kept;
  end

  // Header bytes from the ethertype on, before the optional tag is inserted
  logic [7:0] tail [TailBytes];
  logic [7:0] bytes[ HdrBytes];

  always_comb begin
    tail[0]  = EtherIpv4[15:8];
    tail[1]  = EtherIpv4[7:0];
    tail[2]  = IpVerIhl;
    tail[3]  = ip_tos_q;
    tail[4]  = total_len_q[15:8];
    tail[5]  = total_len_q[7:0];
    tail[6]  = ip_id_q[15:8];
    tail[7]  = ip_id_q[7:0];
    tail[8]  = IpFlagsDf[15:8];
    tail[9]  = IpFlagsDf[7:0];
    tail[10] = ip_ttl_q;
    tail[11] = IpProtoTcp;
    tail[12] = ip_csum_q[15:8];
    tail[13] = ip_csum_q[7:0];
    for (int i = 0; i < 4; i++) begin
      tail[14+i] = src_ip_q[31-8*i-:8];
      tail[18+i] = dst_ip_q[31-8*i-:8];
    end
    tail[22] = src_port_q[15:8];
    tail[23] = src_port_q[7:0];
    tail[24] = dst_port_q[15:8];
    tail[25] = dst_port_q[7:0];
    for (int i = 0; i < 4; i++) begin
      tail[26+i] = seq_q[31-8*i-:8];
      tail[30+i] = ack_q[31-8*i-:8];
    end
    tail[34] = {tcp_hdr_len[5:2], 4'h0};
    tail[35] = tcp_flags_q;
    tail[36] = wnd_q[15:8];
    tail[37] = wnd_q[7:0];
    tail[38] = tcp_csum_q[15:8];
    tail[39] = tcp_csum_q[7:0];
    tail[40] = 8'h00;
    tail[41] = 8'h00;
    tail[42] = TsOptHead0[15:8];
    tail[43] = TsOptHead0[7:0];
    tail[44] = TsOptHead1[15:8];
    tail[45] = TsOptHead1[7:0];
    for (int i = 0; i < 4; i++) begin
      tail[46+i] = tsval_q[31-8*i-:8];
      tail[50+i] = tsecr_q[31-8*i-:8];
    end
  end

  // Place addresses, optional tag and the rest
  always_comb begin
    for (int i = 0; i < HdrBytes; i++) begin
      bytes[i] = 8'h00;
    end
    for (int i = 0; i < 6; i++) begin
      bytes[i]   = dst_mac_q[47-8*i-:8];
      bytes[6+i] = src_mac_q[47-8*i-:8];
    end
    if (vlan_en_q) begin
      bytes[12] = EtherVlan[15:8];
      bytes[13] = EtherVlan[7:0];
      bytes[14] = vlan_tci_q[15:8];
      bytes[15] = vlan_tci_q[7:0];
      for (int i = 0; i < TailBytes; i++) begin
        bytes[12+VlanLen+i] = tail[i];
      end
    end else begin
      for (int i = 0; i < TailBytes; i++) begin
        bytes[12+i] = tail[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < HdrBytes; i++) begin
      hdr_bytes[8*i+:8] = bytes[i];
    end
  end

  assign hdr_len = 7'(EthLen + IpLen) + 7'(tcp_hdr_len) + (vlan_en_q ? 7'(VlanLen) : 7'd0);
endmodule
