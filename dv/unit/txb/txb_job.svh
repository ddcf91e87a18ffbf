// Frame builder job and its expected frame

typedef byte unsigned txb_bytes_t[$];

class txb_job;
  // Job fields
  int unsigned id;
  mz_pkg::job_kind_e kind;
  int unsigned sid;
  bit vlan_en;
  bit [15:0] vlan_tci;
  bit [47:0] dst_mac;
  bit [47:0] src_mac;
  bit [31:0] src_ip;
  bit [31:0] dst_ip;
  bit [7:0] ip_ttl;
  bit [7:0] ip_tos;
  bit [15:0] ip_id;
  bit [15:0] src_port;
  bit [15:0] dst_port;
  bit [31:0] seq;
  bit [31:0] ack;
  bit [7:0] tcp_flags;
  bit [15:0] wnd;
  bit ts_en;
  bit [31:0] tsval;
  bit [31:0] tsecr;
  bit spec_header;
  int unsigned tmpl;
  int unsigned hbuf_offset;
  int unsigned rtx_slot;
  txb_bytes_t payload;

  // TLS host segment: record number, offset in the record, message length
  mz_pkg::mode_e mode;
  bit [63:0] rec_seq;
  int unsigned rec_off;
  int unsigned rec_len;

  // Second variant, taken when the lead frame ends aborted
  bit alt_valid;
  int unsigned alt_lead_id;
  bit [31:0] primary_seq;
  bit [15:0] primary_ip_id;
  bit [31:0] alt_seq;
  bit [15:0] alt_ip_id;

  // Stimulus choices
  bit give_verdict;
  bit verdict_ok;
  int verdict_delay;
  bit killed;
  int dry_after;
  int info_delay;
  bit [1:0] ctr_mask;
  bit [47:0] tod_bcd;

  // Observed
  longint accept_cycle;
  longint beat0_valid_cycle;
  longint last_beat_cycle;

  function new();
    give_verdict = 1'b0;
    verdict_ok = 1'b1;
    verdict_delay = 1;
    killed = 1'b0;
    dry_after = -1;
    info_delay = 1;
    ctr_mask = '0;
    tod_bcd = '0;
    accept_cycle = -1;
    beat0_valid_cycle = -1;
    last_beat_cycle = -1;
    alt_valid = 1'b0;
    mode = mz_pkg::MODE_TCP;
    rec_seq = '0;
    rec_off = 0;
    rec_len = 0;
  endfunction

  function int unsigned pay_len();
    return payload.size();
  endfunction

  function bit is_fire();
    return kind == mz_pkg::JOB_FIRE;
  endfunction

  // Header length on the wire
  function int unsigned hdr_len();
    if (kind == mz_pkg::JOB_RAW) return 0;
    return 14 + (vlan_en ? 4 : 0) + 20 + 20 + (ts_en ? 12 : 0);
  endfunction

  // Ones' complement sum of big-endian 16-bit words, odd byte padded
  static function longint unsigned sum16(const ref txb_bytes_t data, input longint unsigned sum);
    for (int i = 0; i < data.size(); i += 2) begin
      sum += {data[i], (i + 1 < data.size()) ? data[i+1] : 8'h00};
    end
    return sum;
  endfunction

  static function bit [15:0] fold(input longint unsigned sum);
    while ((sum >> 16) != 0) sum = (sum & 64'hffff) + (sum >> 16);
    return sum[15:0];
  endfunction

  function bit [15:0] payload_sum();
    if (kind == mz_pkg::JOB_RAW || kind == mz_pkg::JOB_CTRL) return 16'h0000;
    return fold(sum16(payload, 0));
  endfunction

  static function void put(ref txb_bytes_t data, input longint unsigned value, input int count);
    for (int i = count - 1; i >= 0; i--) data.push_back(8'(value >> (8 * i)));
  endfunction

  // Expected frame, built the standard way
  function txb_bytes_t frame();
    txb_bytes_t eth;
    txb_bytes_t ip;
    txb_bytes_t tcp;
    txb_bytes_t pseudo;
    bit [15:0] ip_csum;
    bit [15:0] tcp_csum;
    int unsigned tcp_len;
    longint unsigned sum;
    if (kind == mz_pkg::JOB_RAW) return payload;

    put(eth, dst_mac, 6);
    put(eth, src_mac, 6);
    if (vlan_en) begin
      put(eth, 16'h8100, 2);
      put(eth, vlan_tci, 2);
    end
    put(eth, 16'h0800, 2);

    tcp_len = (ts_en ? 32 : 20) + pay_len();
    put(ip, 8'h45, 1);
    put(ip, ip_tos, 1);
    put(ip, 20 + tcp_len, 2);
    put(ip, ip_id, 2);
    put(ip, 16'h4000, 2);
    put(ip, ip_ttl, 1);
    put(ip, 8'd6, 1);
    put(ip, 16'h0000, 2);
    put(ip, src_ip, 4);
    put(ip, dst_ip, 4);
    ip_csum = ~fold(sum16(ip, 0));
    ip[10]  = ip_csum[15:8];
    ip[11]  = ip_csum[7:0];

    put(tcp, src_port, 2);
    put(tcp, dst_port, 2);
    put(tcp, seq, 4);
    put(tcp, ack, 4);
    put(tcp, ts_en ? 8'h80 : 8'h50, 1);
    put(tcp, tcp_flags, 1);
    put(tcp, wnd, 2);
    put(tcp, 16'h0000, 2);
    put(tcp, 16'h0000, 2);
    if (ts_en) begin
      put(tcp, 32'h0101_080a, 4);
      put(tcp, tsval, 4);
      put(tcp, tsecr, 4);
    end
    put(pseudo, src_ip, 4);
    put(pseudo, dst_ip, 4);
    put(pseudo, 16'h0006, 2);
    put(pseudo, tcp_len, 2);
    sum = sum16(pseudo, 0);
    sum = sum16(tcp, sum);
    sum = sum16(payload, sum);
    tcp_csum = ~fold(sum);
    tcp[16] = tcp_csum[15:8];
    tcp[17] = tcp_csum[7:0];

    return {eth, ip, tcp, payload};
  endfunction

  function string describe();
    return $sformatf(
        "id=%0d kind=%s sid=%0d len=%0d vlan=%0b ts=%0b",
        id,
        kind.name(),
        sid,
        pay_len(),
        vlan_en,
        ts_en
    );
  endfunction
endclass
