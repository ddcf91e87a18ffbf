// Timer unit internal types

package mz_tmr_pkg;
  import mz_pkg::*;

  // Time base and fixed-point widths
  localparam int unsigned TickW = 32;
  localparam int unsigned SrttW = 34;
  localparam int unsigned RttvarW = 33;
  localparam int unsigned FloorW = 24;
  localparam int unsigned BackoffW = 8;
  localparam int unsigned ProbesW = 8;
  localparam int unsigned DupCountW = 2;

  // Merged facts of a session. A window is kept to one bit past any mss, and
  // advance, duplicate and in-order counts saturate at 7.
  localparam int unsigned WndW = 17;
  localparam int unsigned FactCountW = 3;
  localparam int unsigned StepW = 20;

  // Congestion control constants in segments
  localparam int unsigned InitCwndSegs = 10;
  localparam int unsigned DupThresh = 3;

  // Queue depths and the state pipeline length from read to write
  localparam int unsigned InQueueDepth = 4;
  localparam int unsigned ReqDepth = 16;
  localparam int unsigned PipeDepth = 10;

  // Keepalive age held below the serial-number horizon
  localparam logic [TickW-1:0] MaxAge = 32'h7fff_ffff;

  typedef logic [TickW-1:0] tmr_time_t;

  // Serial-number order of two sequence numbers or times
  function automatic logic serial_ge(input logic [31:0] a, input logic [31:0] b);
    return $signed(a - b) >= 32'sd0;
  endfunction

  // Per-session timer and congestion state, one RAM word
  typedef struct packed {
    logic active;
    logic [15:0] mss;
    logic [FloorW-1:0] floor;
    seq_t snd_una;
    seq_t snd_nxt;
    logic short_wnd;
    logic closing;
    logic [31:0] cwnd;
    logic [31:0] ssthresh;
    logic [31:0] bytes_acked;
    logic in_recovery;
    logic rto_recovery;
    seq_t recover;
    logic [DupCountW-1:0] dup_count;
    logic rtx_armed;
    tmr_time_t rtx_deadline;
    logic [BackoffW-1:0] backoff;
    logic [31:0] rto;
    logic [31:0] rto_cur;
    logic rtt_seen;
    logic [SrttW-1:0] srtt8;
    logic [RttvarW-1:0] rttvar4;
    logic timed_valid;
    seq_t timed_end;
    tmr_time_t timed_start;
    logic delack_count;
    logic delack_armed;
    tmr_time_t delack_deadline;
    logic persist_armed;
    logic persist_fired;
    tmr_time_t persist_deadline;
    logic [31:0] persist_intvl;
    tmr_time_t ka_start;
    logic [ProbesW-1:0] ka_probes;
  } tmr_state_t;

  // Operations through the state pipeline
  typedef enum logic [2:0] {
    TMR_OP_INSTALL = 3'd0,
    TMR_OP_RELEASE = 3'd1,
    TMR_OP_ACK = 3'd2,
    TMR_OP_COMMIT = 3'd3,
    TMR_OP_DDR_ERR = 3'd4,
    TMR_OP_VISIT = 3'd5
  } tmr_op_e;

  // Install or handback broadcast after the floor product
  typedef struct packed {
    sid_t sid;
    logic active;
    logic [15:0] mss;
    logic [FloorW-1:0] floor;
    logic [31:0] cwnd_init;
    seq_t snd_nxt;
    logic short_wnd;
  } tmr_inst_t;

  // Merged facts of the received segments of a session. The sequence and
  // window words come from their fact RAMs a cycle after the pick.
  typedef struct packed {
    sid_t sid;
    logic una_valid;
    logic [FactCountW-1:0] advances;
    seq_t snd_una;
    logic [WndW-1:0] peer_wnd;
    logic [FactCountW-1:0] dups;
    logic [FactCountW-1:0] in_order;
    logic rst;
    logic fin;
  } tmr_ack_t;

  // Merged commits of a session
  typedef struct packed {
    sid_t sid;
    seq_t snd_nxt;
    logic data;
    logic resend;
  } tmr_commit_t;

  // Operation as it enters the pipeline
  typedef struct packed {
    tmr_op_e kind;
    sid_t sid;
    tmr_time_t now;
    tmr_inst_t inst;
    tmr_ack_t ack;
    tmr_commit_t commit;
  } tmr_op_t;

  // Congestion window actions
  typedef enum logic [2:0] {
    CC_NONE = 3'd0,
    CC_SLOW_START = 3'd1,
    CC_AVOID = 3'd2,
    CC_PARTIAL = 3'd3,
    CC_FULL = 3'd4,
    CC_INFLATE = 3'd5,
    CC_FAST_RTX = 3'd6,
    CC_TIMEOUT = 3'd7
  } cc_action_e;

  // Timer updates applied when the deadlines are formed
  typedef enum logic [2:0] {
    ARM_KEEP = 3'd0,
    ARM_STOP = 3'd1,
    ARM_START = 3'd2,
    ARM_BACKOFF = 3'd3,
    ARM_RESET = 3'd4
  } arm_e;

  // Timer settings, registered on entry
  typedef struct packed {
    logic [31:0] rto_init;
    logic [31:0] rto_min;
    logic [31:0] rto_max;
    logic [7:0]  retry_limit;
    logic [15:0] delack;
    logic [31:0] keepalive_idle;
    logic [31:0] keepalive_intvl;
    logic [7:0]  keepalive_probes;
    logic [31:0] persist;
  } tmr_cfg_t;

  // Requests as queued
  typedef struct packed {
    sid_t sid;
    tmr_req_e kind;
    handback_reason_e reason;
  } tmr_req_t;

  typedef struct packed {
    sid_t sid;
    seq_t seq;
    rtx_kind_e kind;
  } rtx_req_t;
endpackage
