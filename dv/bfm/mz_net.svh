// Ethernet, IPv4 and TCP helpers

localparam int unsigned EthTypeIpv4 = 16'h0800;
localparam int unsigned EthTypeVlan = 16'h8100;
localparam int unsigned IpProtoTcp = 6;

localparam logic [7:0] TcpFlagFin = 8'h01;
localparam logic [7:0] TcpFlagSyn = 8'h02;
localparam logic [7:0] TcpFlagRst = 8'h04;
localparam logic [7:0] TcpFlagPsh = 8'h08;
localparam logic [7:0] TcpFlagAck = 8'h10;

// Parsed view of one TCP/IPv4 frame
class mz_segment;
  bit               valid;
  // Addresses and ports were read, though the frame may be cut short
  bit               tuple_valid;
  bit               vlan_present;
  logic      [15:0] vlan_tci;
  logic      [47:0] dst_mac;
  logic      [47:0] src_mac;
  int               ip_offset;
  int               tcp_offset;
  int               payload_offset;
  logic      [ 7:0] ip_tos;
  logic      [15:0] ip_total_len;
  logic      [15:0] ip_id;
  logic      [15:0] ip_flags_frag;
  logic      [ 7:0] ip_ttl;
  logic      [31:0] src_ip;
  logic      [31:0] dst_ip;
  logic      [15:0] src_port;
  logic      [15:0] dst_port;
  logic      [31:0] seq;
  logic      [31:0] ack;
  logic      [ 7:0] flags;
  logic      [15:0] window;
  bit               ts_present;
  logic      [31:0] ts_val;
  logic      [31:0] ts_ecr;
  bit               ip_sum_ok;
  bit               tcp_sum_ok;
  mz_bytes_t        payload;

  function string describe();
    return $sformatf(
        "%0d.%0d.%0d.%0d:%0d > %0d.%0d.%0d.%0d:%0d seq=0x%08x ack=0x%08x flags=0x%02x win=%0d len=%0d",
        src_ip[31:24],
        src_ip[23:16],
        src_ip[15:8],
        src_ip[7:0],
        src_port,
        dst_ip[31:24],
        dst_ip[23:16],
        dst_ip[15:8],
        dst_ip[7:0],
        dst_port,
        seq,
        ack,
        flags,
        window,
        payload.size()
    );
  endfunction
endclass

function automatic logic [15:0] mz_ip_checksum(mz_bytes_t data, int offset);
  return ~mz_fold16(mz_sum16(data, offset, 20, 0));
endfunction

// TCP checksum over pseudo header, header and payload, with the checksum field taken as zero
function automatic logic [15:0] mz_tcp_checksum(mz_bytes_t data, int ip_offset, int tcp_offset,
                                                int tcp_bytes);
  longint unsigned sum = 0;
  sum = mz_sum16(data, ip_offset + 12, 8, sum);
  sum += IpProtoTcp;
  sum += tcp_bytes;
  sum = mz_sum16(data, tcp_offset, 16, sum);
  sum = mz_sum16(data, tcp_offset + 18, tcp_bytes - 18, sum);
  return ~mz_fold16(sum);
endfunction

function automatic mz_segment mz_parse_frame(mz_bytes_t data);
  mz_segment segment = new();
  int offset = 14;
  int ip_header;
  int tcp_header;
  int tcp_bytes;
  logic [15:0] ethertype;
  segment.valid = 1'b0;
  segment.tuple_valid = 1'b0;
  if (data.size() < 54) return segment;
  segment.dst_mac = 48'(mz_get_be(data, 0, 6));
  segment.src_mac = 48'(mz_get_be(data, 6, 6));
  ethertype = 16'(mz_get_be(data, 12, 2));
  segment.vlan_present = 1'b0;
  if (ethertype == EthTypeVlan) begin
    segment.vlan_present = 1'b1;
    segment.vlan_tci = 16'(mz_get_be(data, 14, 2));
    ethertype = 16'(mz_get_be(data, 16, 2));
    offset = 18;
  end
  if (ethertype != EthTypeIpv4 || data[offset][7:4] != 4) return segment;
  segment.ip_offset = offset;
  ip_header = 4 * int'(data[offset][3:0]);
  segment.ip_tos = data[offset+1];
  segment.ip_total_len = 16'(mz_get_be(data, offset + 2, 2));
  segment.ip_id = 16'(mz_get_be(data, offset + 4, 2));
  segment.ip_flags_frag = 16'(mz_get_be(data, offset + 6, 2));
  segment.ip_ttl = data[offset+8];
  if (data[offset+9] != IpProtoTcp) return segment;
  segment.src_ip = 32'(mz_get_be(data, offset + 12, 4));
  segment.dst_ip = 32'(mz_get_be(data, offset + 16, 4));
  segment.ip_sum_ok = (mz_fold16(mz_sum16(data, offset, ip_header, 0)) == 16'hffff);
  segment.tcp_offset = offset + ip_header;
  if (segment.tcp_offset + 8 > data.size()) return segment;
  segment.src_port = 16'(mz_get_be(data, segment.tcp_offset, 2));
  segment.dst_port = 16'(mz_get_be(data, segment.tcp_offset + 2, 2));
  segment.seq = 32'(mz_get_be(data, segment.tcp_offset + 4, 4));
  segment.tuple_valid = 1'b1;
  if (segment.tcp_offset + 20 > data.size()) return segment;
  segment.ack = 32'(mz_get_be(data, segment.tcp_offset + 8, 4));
  tcp_header = 4 * int'(data[segment.tcp_offset+12][7:4]);
  segment.flags = data[segment.tcp_offset+13];
  segment.window = 16'(mz_get_be(data, segment.tcp_offset + 14, 2));
  segment.payload_offset = segment.tcp_offset + tcp_header;
  tcp_bytes = int'(segment.ip_total_len) - ip_header;
  if (segment.ip_offset + int'(segment.ip_total_len) > data.size() || tcp_bytes < tcp_header)
    return segment;

  // Find the timestamps option
  segment.ts_present = 1'b0;
  for (int position = segment.tcp_offset + 20; position < segment.payload_offset;) begin
    byte unsigned kind = data[position];
    if (kind == 0) break;
    if (kind == 1) begin
      position++;
      continue;
    end
    if (kind == 8 && position + 10 <= segment.payload_offset) begin
      segment.ts_present = 1'b1;
      segment.ts_val = 32'(mz_get_be(data, position + 2, 4));
      segment.ts_ecr = 32'(mz_get_be(data, position + 6, 4));
    end
    if (position + 1 >= segment.payload_offset || data[position+1] < 2) break;
    position += data[position+1];
  end
  segment.tcp_sum_ok = (mz_tcp_checksum(data, segment.ip_offset, segment.tcp_offset, tcp_bytes) ==
                        16'(mz_get_be(data, segment.tcp_offset + 16, 2)));
  for (int i = segment.payload_offset; i < segment.ip_offset + int'(segment.ip_total_len); i++)
  segment.payload.push_back(data[i]);
  segment.valid = 1'b1;
  return segment;
endfunction

// Build a TCP/IPv4 frame; the timestamps option is NOP, NOP, TS when ts_on is set
function automatic mz_bytes_t mz_build_frame(
    logic [47:0] dst_mac, logic [47:0] src_mac, bit vlan_on, logic [15:0] vlan_tci, logic [7:0] tos,
    logic [15:0] ip_id, logic [7:0] ttl, logic [31:0] src_ip, logic [31:0] dst_ip,
    logic [15:0] src_port, logic [15:0] dst_port, logic [31:0] seq, logic [31:0] ack,
    logic [7:0] flags, logic [15:0] window, bit ts_on, logic [31:0] ts_val, logic [31:0] ts_ecr,
    mz_bytes_t payload);
  mz_bytes_t frame;
  int ip_offset;
  int tcp_offset;
  int tcp_header = ts_on ? 32 : 20;
  int total = 20 + tcp_header + payload.size();
  frame = {};
  repeat (6) frame.push_back(8'h00);
  repeat (6) frame.push_back(8'h00);
  mz_put_be(frame, 0, 6, dst_mac);
  mz_put_be(frame, 6, 6, src_mac);
  if (vlan_on) begin
    frame.push_back(8'h81);
    frame.push_back(8'h00);
    frame.push_back(vlan_tci[15:8]);
    frame.push_back(vlan_tci[7:0]);
  end
  frame.push_back(8'h08);
  frame.push_back(8'h00);
  ip_offset = frame.size();
  repeat (20 + tcp_header) frame.push_back(8'h00);
  frame[ip_offset]   = 8'h45;
  frame[ip_offset+1] = tos;
  mz_put_be(frame, ip_offset + 2, 2, total);
  mz_put_be(frame, ip_offset + 4, 2, ip_id);
  mz_put_be(frame, ip_offset + 6, 2, 16'h4000);
  frame[ip_offset+8] = ttl;
  frame[ip_offset+9] = IpProtoTcp;
  mz_put_be(frame, ip_offset + 12, 4, src_ip);
  mz_put_be(frame, ip_offset + 16, 4, dst_ip);
  mz_put_be(frame, ip_offset + 10, 2, mz_ip_checksum(frame, ip_offset));
  tcp_offset = ip_offset + 20;
  mz_put_be(frame, tcp_offset, 2, src_port);
  mz_put_be(frame, tcp_offset + 2, 2, dst_port);
  mz_put_be(frame, tcp_offset + 4, 4, seq);
  mz_put_be(frame, tcp_offset + 8, 4, ack);
  frame[tcp_offset+12] = 8'((tcp_header / 4) << 4);
  frame[tcp_offset+13] = flags;
  mz_put_be(frame, tcp_offset + 14, 2, window);
  if (ts_on) begin
    frame[tcp_offset+20] = 8'h01;
    frame[tcp_offset+21] = 8'h01;
    frame[tcp_offset+22] = 8'h08;
    frame[tcp_offset+23] = 8'h0a;
    mz_put_be(frame, tcp_offset + 24, 4, ts_val);
    mz_put_be(frame, tcp_offset + 28, 4, ts_ecr);
  end
  foreach (payload[i]) frame.push_back(payload[i]);
  mz_put_be(frame, tcp_offset + 16, 2, mz_tcp_checksum(
            frame, ip_offset, tcp_offset, tcp_header + payload.size()));
  return frame;
endfunction
