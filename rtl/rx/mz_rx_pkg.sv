// Receive path definitions

package mz_rx_pkg;
  import mz_pkg::*;

  // Frame sizes
  localparam int unsigned BeatIdxW = 12;
  localparam int unsigned FrameLenW = 16;
  localparam int unsigned OptWinW = 4;

  // Receive FIFO of 16-byte entries
  localparam int unsigned RxEntryW = 128;
  localparam int unsigned RxFifoDepth = 1024;
  localparam int unsigned RxPtrW = $clog2(RxFifoDepth);
  localparam int unsigned RxCountW = RxPtrW + 1;
  localparam int unsigned RxDescDepth = 32;
  localparam int unsigned RxDescCountW = $clog2(RxDescDepth + 1);

  // Event sizes
  localparam int unsigned OutBeatsW = 12;
  localparam int unsigned RoomW = 12;
  localparam int unsigned PendW = 14;

  // Ethernet and IPv4 constants
  localparam logic [15:0] EtherVlan = 16'h8100;
  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [7:0] ProtoTcp = 8'd6;

  // Four-tuple as seen from the engine
  typedef struct packed {
    logic [31:0] local_ip;
    logic [31:0] peer_ip;
    logic [15:0] local_port;
    logic [15:0] peer_port;
  } tuple_t;

  // Header fields of one received frame
  typedef struct packed {
    logic user;
    logic [FrameLenW-1:0] bytes;
    logic vlan;
    logic is_ipv4;
    logic [3:0] ip_version;
    logic [3:0] ihl;
    logic [15:0] total_len;
    logic fragment;
    logic [7:0] protocol;
    logic [15:0] tcp_len;
    logic [3:0] doff;
    logic [7:0] flags;
    seq_t seq;
    seq_t ack;
    logic [15:0] window;
  } rx_frame_t;

  // Event to build from one stored frame
  typedef struct packed {
    logic raw;
    logic [3:0] first_entry;
    logic [3:0] shift;
    logic [FrameLenW-1:0] len;
    sid_t sid;
    logic [7:0] flags;
    seq_t seq;
  } rx_event_t;

  // What the reader does with one stored frame
  typedef struct packed {
    logic deliver;
    logic [RxCountW-1:0] entries;
    rx_event_t event_info;
  } rx_desc_t;

  // Per-session receive state
  typedef struct packed {
    seq_t snd_una;
    logic [15:0] peer_wnd;
    logic [3:0] peer_wscale;
    seq_t rcv_nxt;
    logic [31:0] ts_recent;
    logic [1:0] dup_count;
    logic [31:0] rcv_span;
  } rx_sess_t;

  // Big-endian 32-bit field from four lanes, first byte in the low lane
  function automatic logic [31:0] be32(input logic [31:0] lanes);
    return {lanes[7:0], lanes[15:8], lanes[23:16], lanes[31:24]};
  endfunction

  function automatic logic [15:0] be16(input logic [15:0] lanes);
    return {lanes[7:0], lanes[15:8]};
  endfunction

  // Window of eight bytes starting two or six bytes into a beat, given the
  // top six bytes of that beat and the low six bytes of the next
  function automatic logic [63:0] realign(input logic [47:0] lo_top, input logic [47:0] hi_low,
                                          input logic shift6);
    return shift6 ? {hi_low, lo_top[47:32]} : {hi_low[15:0], lo_top};
  endfunction
endpackage
