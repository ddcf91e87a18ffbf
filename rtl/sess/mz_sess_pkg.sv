// Session unit internal types

package mz_sess_pkg;
  import mz_pkg::*;

  // Queue and table sizes
  localparam int unsigned FirePoolDepth = 8;
  localparam int unsigned FirePoolW = $clog2(FirePoolDepth);
  localparam int unsigned FirePerSession = 4;
  // Pool places that fires held behind a started message may take in all
  localparam int unsigned HeldPlaces = 6;
  /* verilator lint_off UNUSEDPARAM */
  // Places of the hit buffer, each lent to the trigger unit as one credit
  localparam int unsigned HitCredits = 4;
  // A prepare request waits until the port frees in at most this many cycles
  localparam int unsigned PrepLead = 9;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned OldestWidth = 8;
  localparam int unsigned OldestW = $clog2(OldestWidth);
  localparam int unsigned FlightDepth = 8;
  localparam int unsigned FlightW = $clog2(FlightDepth);
  localparam int unsigned SendPerSession = 4;
  localparam int unsigned SendPtrW = $clog2(SendPerSession);
  localparam int unsigned RawDepth = 8;
  localparam int unsigned OrderW = 16;
  localparam int unsigned AgeW = 16;

  // A session holds at most this many fires that can still abort
  localparam int unsigned MaxUndecided = 2;
  localparam int unsigned MaxAhead = 3;

  // A fire held behind its own message is taken when the port frees in this many cycles.
  // Two of them cover the cycles that the checksum beat of the last segment can hold it.
  localparam int unsigned HeldLead = 9;

  // Initial congestion window in segments
  localparam int unsigned InitCwndSegs = 10;

  typedef logic [FlightW-1:0] flight_idx_t;
  typedef logic [OrderW-1:0] order_t;

  typedef enum logic [1:0] {
    SESS_FREE   = 2'd0,
    SESS_ACTIVE = 2'd1,
    SESS_DRAIN  = 2'd2,
    SESS_STOP   = 2'd3
  } sess_state_e;

  // Header fields written at install and read for every job
  typedef struct packed {
    mode_e mode;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic vlan_en;
    logic [15:0] vlan_tci;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [7:0] ip_ttl;
    logic [7:0] ip_tos;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic ts_en;
    logic [15:0] wnd;
    logic [31:0] ts_offset;
  } sess_hdr_t;

  // Request entering the job builder
  typedef struct packed {
    job_kind_e kind;
    sid_t sid;
    trg_t trg;
    tmpl_t tmpl;
    spec_e spec;
    ctr_mask_t ctr_mask;
    tick_t tick;
    logic [15:0] len;
    logic [HbufAddrW-1:0] hbuf_offset;
    logic msg_start;
    logic msg_last;
    logic [15:0] msg_len;
    logic [15:0] msg_total;
    logic tls;
    logic [RecBytesW-1:0] rec_off;
    logic [RecBytesW-1:0] rec_len;
    tag_t tag;
    seq_t rtx_seq;
    logic [15:0] rtx_sum;
    logic [3:0] rtx_slot;
    logic keepalive;
    logic early;
    logic early_pair;
    prep_id_t early_id;
    // Wait of a fire since it joined the pool
    logic [AgeW-1:0] age;
  } job_req_t;

  // Job as built, with its second variant and its bookkeeping
  typedef struct packed {
    job_kind_e kind;
    sid_t sid;
    sess_hdr_t hdr;
    seq_t seq;
    seq_t ack;
    logic [7:0] tcp_flags;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [15:0] pay_len;
    logic [15:0] ip_id;
    spec_e spec;
    trg_t trg;
    tmpl_t tmpl;
    tick_t tick;
    ctr_mask_t ctr_mask;
    ctr_ahead_t ctr_ahead;
    rec_t rec_seq;
    logic [HbufAddrW-1:0] hbuf_offset;
    logic [RecBytesW-1:0] rec_off;
    logic [RecBytesW-1:0] rec_len;
    logic [3:0] rtx_slot;
    logic [15:0] pay_sum;
    logic has_lead;
    flight_idx_t lead;
    seq_t alt_seq;
    logic [15:0] alt_ip_id;
    rec_t alt_rec_seq;
    ctr_ahead_t alt_ctr_ahead;
    logic takes_rec;
    logic takes_ip_id;
    logic msg_start;
    logic msg_last;
    logic [15:0] msg_len;
    logic [15:0] msg_total;
    tag_t tag;
    logic early;
    logic early_pair;
    prep_id_t early_id;
    // Built behind its message's last segment, so DESC waits for that segment's commit
    logic desc_late;
    // A spec = none fire that starts only on a passing verdict of its DESC check
    logic desc_wait;
    logic [AgeW-1:0] age;
  } job_t;

  // Frame between its job and its end on the wire
  typedef struct packed {
    job_kind_e kind;
    sid_t sid;
    trg_t trg;
    tmpl_t tmpl;
    spec_e spec;
    logic undecided;
    logic verdict_due;
    logic checked;
    logic ok;
    logic ok_alt;
    refuse_reason_e reason;
    refuse_reason_e reason_alt;
    logic has_lead;
    flight_idx_t lead;
    logic alt_used;
    seq_t seq;
    seq_t alt_seq;
    logic [15:0] pay_len;
    logic [15:0] ip_id;
    logic [15:0] alt_ip_id;
    rec_t rec_seq;
    rec_t alt_rec_seq;
    ctr_mask_t ctr_mask;
    logic takes_rec;
    logic ends_rec;
    logic takes_ip_id;
    logic msg_start;
    logic msg_last;
    logic [15:0] msg_total;
    tag_t tag;
    logic [7:0] tcp_flags;
    logic [31:0] tsval;
    // Verdict waits for the end of its message's last segment, then checks DESC again
    logic desc_late;
    logic desc_check;
  } flight_t;

  // Job in the check stage, with the ends it is checked against
  typedef struct packed {
    job_t job;
    seq_t end_seq;
    seq_t alt_end;
    seq_t msg_end;
    seq_t alt_msg_end;
    seq_t una;
    seq_t wnd_edge;
    seq_t cwnd_edge;
    seq_t ring_edge;
    logic desc;
  } check_t;

  // One-beat refusal on its way to the event stream
  typedef struct packed {
    trg_t trg;
    tmpl_t tmpl;
    sid_t sid;
    refuse_reason_e reason;
  } refusal_t;

  // Completion on its way to the done channel
  typedef struct packed {
    tag_t tag;
    opcode_e opcode;
    status_e status;
    logic [63:0] detail;
  } done_t;

  // Step a record number by one in 16-bit pieces, each carried from the pieces below
  function automatic rec_t step_rec(rec_t value, logic down);
    rec_t up;
    rec_t back;
    logic carry;
    logic borrow;
    carry  = 1'b1;
    borrow = 1'b1;
    // Form both steps from the value alone, so that the direction picks at the end
    for (int piece = 0; piece < RecW / 16; piece++) begin
      up[piece*16+:16] = value[piece*16+:16] + 16'(carry);
      back[piece*16+:16] = value[piece*16+:16] - 16'(borrow);
      carry = carry && (value[piece*16+:16] == 16'hffff);
      borrow = borrow && (value[piece*16+:16] == 16'h0000);
    end
    return down ? back : up;
  endfunction

  // Oldest ready entry. older[j][i] is set when entry j is older than entry i.
  typedef struct packed {
    logic valid;
    logic [OldestW-1:0] index;
  } oldest_t;

  function automatic oldest_t oldest_pick(input logic [OldestWidth-1:0] ready,
                                          input logic [OldestWidth-1:0][OldestWidth-1:0] older);
    oldest_t pick;
    pick = '0;
    for (int i = 0; i < OldestWidth; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < OldestWidth; j++) begin
        if (ready[j] && older[j][i]) begin
          beaten = 1'b1;
        end
      end
      if (ready[i] && !beaten) begin
        pick.valid = 1'b1;
        pick.index = OldestW'(i);
      end
    end
    return pick;
  endfunction

  // Judge a TLS fire's record slots: bit 1 for the record it issues alone, bit 0
  // for both records, when it follows an open frame and is prepared in two variants
  function automatic logic [1:0] judge_slots(input logic [1:0] pair, input logic tls,
                                             input logic odd, input logic moving,
                                             input logic [1:0] stale);
    logic [1:0] ok;
    ok = pair & ~stale;
    return {!tls || (odd ? ok[1] : ok[0]), !tls || (ok == 2'b11)} & {2{!moving}};
  endfunction

  // Frame report on its way to the event stream
  typedef struct packed {
    logic fired;
    refusal_t refusal;
    seq_t seq;
    logic [15:0] pay_len;
    rec_t rec_seq;
    ptp_t time_first_beat;
  } report_t;
endpackage
