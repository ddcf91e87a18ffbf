// Mainz-TOE shared definitions

package mz_pkg;

  // ---------------------------------------------------------------------------
  // Sizes of the three builds
  // ---------------------------------------------------------------------------

`ifdef MZ_CFG_FORMAL
  localparam int unsigned CfgSessions = 4;
  localparam int unsigned CfgBankBuckets = 1;
  localparam int unsigned CfgWays = 2;
  localparam int unsigned CfgCamEntries = 4;
  localparam int unsigned CfgTemplates = 4;
  localparam int unsigned CfgHostBufBytes = 1024;
  localparam int unsigned CfgDescPerSession = 4;
`elsif MZ_CFG_LAYOUT
  localparam int unsigned CfgSessions = 8;
  localparam int unsigned CfgBankBuckets = 64;
  localparam int unsigned CfgWays = 4;
  localparam int unsigned CfgCamEntries = 32;
  localparam int unsigned CfgTemplates = 64;
  localparam int unsigned CfgHostBufBytes = 16384;
  localparam int unsigned CfgDescPerSession = 32;
`else
  localparam int unsigned CfgSessions = 64;
  localparam int unsigned CfgBankBuckets = 512;
  localparam int unsigned CfgWays = 4;
  localparam int unsigned CfgCamEntries = 32;
  localparam int unsigned CfgTemplates = 512;
  localparam int unsigned CfgHostBufBytes = 65536;
  localparam int unsigned CfgDescPerSession = 32;
`endif

  // Trigger IDs run from 0 to CfgTriggers-1; the CAM adds capacity, not IDs
  localparam int unsigned CfgTriggers = 2 * CfgBankBuckets * CfgWays;

  // ---------------------------------------------------------------------------
  // Field widths, fixed at the full size so encodings never change
  // ---------------------------------------------------------------------------

  localparam int unsigned SidW = 6;
  localparam int unsigned TrgW = 12;
  localparam int unsigned TmplW = 9;
  localparam int unsigned GenW = 4;
  localparam int unsigned StampW = 24;
  localparam int unsigned InstrW = 32;
  localparam int unsigned PriceW = 64;
  localparam int unsigned QtyW = 64;
  localparam int unsigned SeqW = 32;
  localparam int unsigned RecW = 64;
  localparam int unsigned PtpW = 80;
  localparam int unsigned TagW = 16;
  localparam int unsigned FiresW = 8;
  localparam int unsigned DdrAddrW = 40;
  localparam int unsigned HbufAddrW = 16;
  localparam int unsigned TmplLenW = 9;
  localparam int unsigned AppCtrW = 64;

  localparam int unsigned AppCtrs = 2;
  localparam int unsigned MaxPatches = 8;
  localparam int unsigned MaxPatchedBytes = 32;
  localparam int unsigned MaxPatchedBlocks = 4;
  localparam int unsigned MaxTmplBytes = 256;
  localparam int unsigned MaxHitsPerTick = 2 * CfgWays + CfgCamEntries;
  localparam int unsigned TlsOverhead = 22;
  localparam int unsigned TlsMaxBody = 16384;
  localparam int unsigned RecBytesW = 15;
  localparam int unsigned MaxFirePayload = MaxTmplBytes + TlsOverhead;
  localparam int unsigned KsBlocksPerRecord = 18;
  localparam int unsigned HbufReadLatency = 2;
  localparam int unsigned MaxMss = 1460;
  localparam int unsigned MaxRawFrame = 1518;
  localparam int unsigned RamBitsInFlops = 4096;

  // Widths of the external buses
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxiAddrW = 20;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned EvtDataW = 128;
  localparam int unsigned TickDataW = 128;
  localparam int unsigned MacDataW = 64;
  localparam int unsigned DdrDataW = 128;
  localparam int unsigned DdrIdW = 4;

  typedef logic [SidW-1:0] sid_t;
  typedef logic [TrgW-1:0] trg_t;
  typedef logic [TmplW-1:0] tmpl_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic [StampW-1:0] stamp_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [RecW-1:0] rec_t;
  typedef logic [PtpW-1:0] ptp_t;
  typedef logic [TagW-1:0] tag_t;

  // ---------------------------------------------------------------------------
  // Session modes
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MODE_TCP = 2'd0,
    MODE_AES128 = 2'd1,
    MODE_AES256 = 2'd2
  } mode_e;

  // ---------------------------------------------------------------------------
  // Ticks: two 128-bit beats
  // ---------------------------------------------------------------------------

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  typedef struct packed {
    logic signed [PriceW-1:0] price;
    logic [22:0] reserved;
    side_e side;
    logic [7:0] reserved_b;
    logic [InstrW-1:0] instr;
  } tick_beat0_t;

  typedef struct packed {
    logic [31:0] feed_time;
    logic [31:0] feed_seq;
    logic signed [QtyW-1:0] qty;
  } tick_beat1_t;

  typedef struct packed {
    logic [InstrW-1:0] instr;
    side_e side;
    logic signed [PriceW-1:0] price;
    logic signed [QtyW-1:0] qty;
    logic [31:0] feed_seq;
    logic [31:0] feed_time;
  } tick_t;

  // ---------------------------------------------------------------------------
  // Commands: 128-bit words through the command window
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    OP_NOP = 8'h00,
    OP_SESS_INSTALL = 8'h01,
    OP_SESS_HANDBACK = 8'h02,
    OP_TMPL_LOAD = 8'h03,
    OP_ARM = 8'h04,
    OP_DISARM = 8'h05,
    OP_MODIFY = 8'h06,
    OP_HOST_SEND = 8'h07,
    OP_RAW_SEND = 8'h08,
    OP_CTR_SET = 8'h09
  } opcode_e;

  localparam int unsigned CmdMaxWords = 8;

  typedef struct packed {
    logic [95:0] body;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_head_t;

  // SESS_INSTALL: eight words
  typedef struct packed {
    logic [15:0] rate_period;
    logic [15:0] rate_burst;
    logic [7:0] cwnd_floor;
    logic [3:0] own_wscale;
    logic [3:0] peer_wscale;
    logic [15:0] mss;
    logic [15:0] vlan_tci;
    logic [1:0] reserved;
    logic ts_en;
    logic vlan_en;
    logic [1:0] reserved_b;
    mode_e mode;
    logic [1:0] reserved_c;
    sid_t sid;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_install_w0_t;

  typedef struct packed {
    logic [31:0] ts_recent;
    logic [47:0] src_mac;
    logic [47:0] dst_mac;
  } cmd_install_w1_t;

  typedef struct packed {
    seq_t snd_nxt;
    logic [15:0] dst_port;
    logic [15:0] src_port;
    logic [31:0] dst_ip;
    logic [31:0] src_ip;
  } cmd_install_w2_t;

  typedef struct packed {
    rec_t rec_seq;
    logic [15:0] rcv_wnd;
    logic [15:0] peer_wnd;
    seq_t rcv_nxt;
  } cmd_install_w3_t;

  // Words 4 and 5 carry the key, key[127:0] then key[255:128]
  typedef struct packed {
    logic [31:0] ts_offset;
    logic [95:0] iv;
  } cmd_install_w6_t;

  typedef struct packed {
    logic [47:0] reserved;
    logic [15:0] ip_id;
    logic [7:0] ip_tos;
    logic [7:0] ip_ttl;
    logic [7:0] ring_log2;
    logic [DdrAddrW-1:0] ring_base;
  } cmd_install_w7_t;

  // SESS_HANDBACK, one word
  typedef struct packed {
    logic [89:0] reserved;
    sid_t sid;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_handback_t;

  // TMPL_LOAD: one head word and one word of four patch descriptors per four patches
  typedef enum logic [3:0] {
    PATCH_BIN_CTR = 4'd0,
    PATCH_ASCII_CTR = 4'd1,
    PATCH_BCD_TIME = 4'd2,
    PATCH_SUM8 = 4'd3,
    PATCH_TICK_BIN = 4'd4
  } patch_kind_e;

  typedef enum logic [2:0] {
    TICK_FIELD_INSTR = 3'd0,
    TICK_FIELD_SIDE = 3'd1,
    TICK_FIELD_PRICE = 3'd2,
    TICK_FIELD_QTY = 3'd3,
    TICK_FIELD_FEED_SEQ = 3'd4,
    TICK_FIELD_FEED_TIME = 3'd5
  } tick_field_e;

  typedef struct packed {
    logic [7:0]  arg;
    logic [6:0]  reserved;
    patch_kind_e kind;
    logic [4:0]  width;
    logic [7:0]  offset;
  } patch_desc_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [HbufAddrW-1:0] hbuf_offset;
    logic [3:0] reserved_b;
    logic [3:0] npatch;
    logic [6:0] reserved_c;
    logic [TmplLenW-1:0] len;
    logic [9:0] reserved_d;
    sid_t sid;
    logic [6:0] reserved_e;
    tmpl_t tmpl;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_tmpl_load_t;

  // ARM and MODIFY: two words
  typedef enum logic [2:0] {
    COND_ANY = 3'd0,
    COND_LE  = 3'd1,
    COND_LT  = 3'd2,
    COND_GE  = 3'd3,
    COND_GT  = 3'd4,
    COND_EQ  = 3'd5
  } cond_e;

  typedef enum logic {
    SPEC_NONE   = 1'b0,
    SPEC_HEADER = 1'b1
  } spec_e;

  typedef struct packed {
    logic [7:0] reserved_e;
    logic [InstrW-1:0] instr;
    logic [7:0] reserved;
    logic [FiresW-1:0] fires;
    logic [2:0] reserved_b;
    spec_e spec;
    cond_e cond;
    side_e side;
    logic [6:0] reserved_c;
    tmpl_t tmpl;
    logic [3:0] reserved_d;
    trg_t trg;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_arm_w0_t;

  typedef struct packed {
    logic [63:0] reserved;
    logic signed [PriceW-1:0] price;
  } cmd_arm_w1_t;

  // DISARM, one word
  typedef struct packed {
    logic [83:0] reserved;
    trg_t trg;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_disarm_t;

  // HOST_SEND and RAW_SEND, one word
  typedef struct packed {
    logic [31:0] reserved;
    logic [15:0] len;
    logic [HbufAddrW-1:0] hbuf_offset;
    logic [9:0] reserved_b;
    sid_t sid;
    logic [15:0] reserved_c;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_send_t;

  // CTR_SET, one word
  typedef struct packed {
    logic [AppCtrW-1:0] value;
    logic [15:0] reserved;
    logic [7:0] ctr;
    logic [1:0] reserved_b;
    sid_t sid;
    tag_t tag;
    logic [7:0] words;
    opcode_e opcode;
  } cmd_ctr_set_t;

  // ---------------------------------------------------------------------------
  // Completion statuses
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_BAD_OPCODE = 8'h01,
    ST_BAD_LENGTH = 8'h02,
    ST_BAD_FIELD = 8'h03,
    ST_NO_SESSION = 8'h04,
    ST_NO_TEMPLATE = 8'h05,
    ST_NO_TRIGGER = 8'h06,
    ST_BUSY = 8'h07,
    ST_TABLE_FULL = 8'h08,
    ST_TRG_EXISTS = 8'h09,
    ST_TMPL_IN_USE = 8'h0a,
    ST_PATCH_LIMIT = 8'h0b,
    ST_SESS_ACTIVE = 8'h0c,
    ST_HANDED_BACK = 8'h0d,
    ST_NOT_READY = 8'h0e,
    ST_SESS_MISMATCH = 8'h0f
  } status_e;

  // DISARM outcome against a tick in flight
  typedef enum logic [1:0] {
    DISARM_WON = 2'd0,
    DISARM_LOST = 2'd1,
    DISARM_EXHAUSTED = 2'd2
  } disarm_outcome_e;

  // ---------------------------------------------------------------------------
  // Refusal and handback reasons
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    RSN_PEER_WINDOW = 4'd0,
    RSN_CWND = 4'd1,
    RSN_RING = 4'd2,
    RSN_RATE = 4'd3,
    RSN_KILL = 4'd4,
    RSN_SESSION = 4'd5,
    RSN_STALE = 4'd6,
    RSN_QUEUE_FULL = 4'd7,
    RSN_DESC = 4'd8
  } refuse_reason_e;

  typedef enum logic [3:0] {
    HB_HOST = 4'd0,
    HB_RST = 4'd1,
    HB_FIN = 4'd2,
    HB_RETRIES = 4'd3,
    HB_KEEPALIVE = 4'd4,
    HB_DDR_ERROR = 4'd5,
    HB_DRAIN_LIMIT = 4'd6
  } handback_reason_e;

  // ---------------------------------------------------------------------------
  // Events: 128-bit beats on the event stream, tlast on the last beat
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    EVT_DONE = 8'h01,
    EVT_FIRED = 8'h02,
    EVT_REFUSED = 8'h03,
    EVT_RX = 8'h04,
    EVT_RX_RAW = 8'h05,
    EVT_HANDBACK = 8'h06
  } evt_type_e;

  // Command completion, one beat
  typedef struct packed {
    logic [63:0] detail;
    logic [15:0] reserved;
    status_e status;
    opcode_e opcode;
    tag_t tag;
    logic [7:0] beats;
    evt_type_e etype;
  } evt_done_t;

  // FIRED, two beats
  typedef struct packed {
    rec_t rec;
    logic [14:0] reserved;
    tmpl_t tmpl;
    logic [3:0] reserved_b;
    trg_t trg;
    logic [1:0] reserved_c;
    sid_t sid;
    logic [7:0] beats;
    evt_type_e etype;
  } evt_fired_b0_t;

  typedef struct packed {
    logic [15:0] len;
    seq_t seq;
    ptp_t time_first_beat;
  } evt_fired_b1_t;

  // REFUSED, one beat
  typedef struct packed {
    logic [71:0] reserved;
    logic [2:0] reserved_b;
    tmpl_t tmpl;
    logic [3:0] reserved_c;
    refuse_reason_e reason;
    trg_t trg;
    logic [1:0] reserved_d;
    sid_t sid;
    logic [7:0] beats;
    evt_type_e etype;
  } evt_refused_t;

  // RX and RX_RAW: one head beat, then the payload or whole frame in
  // ceil(len/16) beats with tkeep on the last one
  typedef struct packed {
    logic [47:0] reserved;
    seq_t seq;
    logic [15:0] len;
    logic [7:0] flags;
    logic [1:0] reserved_b;
    sid_t sid;
    logic [7:0] beats;
    evt_type_e etype;
  } evt_rx_t;

  // HANDBACK, two beats
  typedef struct packed {
    seq_t rcv_nxt;
    seq_t snd_una;
    seq_t snd_nxt;
    logic [3:0] reserved;
    handback_reason_e reason;
    logic [1:0] reserved_b;
    sid_t sid;
    logic [7:0] beats;
    evt_type_e etype;
  } evt_handback_b0_t;

  typedef struct packed {
    logic [15:0] peer_wnd;
    logic [15:0] partial_bytes;
    logic [31:0] ts_recent;
    rec_t rec_seq;
  } evt_handback_b1_t;

  // ---------------------------------------------------------------------------
  // Frame jobs from the session table to the frame builder
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    JOB_FIRE = 3'd0,
    JOB_RESEND = 3'd1,
    JOB_CTRL = 3'd2,
    JOB_HOST_SEG = 3'd3,
    JOB_RAW = 3'd4
  } job_kind_e;

  // TCP flag bits in header order
  localparam int unsigned TcpFin = 0;
  localparam int unsigned TcpSyn = 1;
  localparam int unsigned TcpRst = 2;
  localparam int unsigned TcpPsh = 3;
  localparam int unsigned TcpAck = 4;

  localparam int unsigned JobIdW = 4;
  typedef logic [JobIdW-1:0] job_id_t;

  // Fire prepare buffers. An ID is given again only PrepLife cycles after its
  // last request was taken, when no result of that request is still on the way.
  localparam int unsigned PrepIds = 4;
  localparam int unsigned PrepIdW = $clog2(PrepIds);
  typedef logic [PrepIdW-1:0] prep_id_t;
  localparam int unsigned PrepRoundW = 2;
  typedef logic [PrepRoundW-1:0] prep_round_t;
  localparam int unsigned PrepLife = 12;

  typedef logic [AppCtrs-1:0] ctr_mask_t;
  typedef logic [AppCtrs-1:0][1:0] ctr_ahead_t;

  // Timer requests to the session table
  typedef enum logic [2:0] {
    TMR_ACK_NOW   = 3'd0,
    TMR_PERSIST   = 3'd1,
    TMR_KEEPALIVE = 3'd2,
    TMR_HANDBACK  = 3'd3
  } tmr_req_e;

  typedef enum logic {
    RTX_FAST = 1'b0,
    RTX_RTO  = 1'b1
  } rtx_kind_e;

  // ---------------------------------------------------------------------------
  // AXI4-Lite register map, byte addresses
  // ---------------------------------------------------------------------------

  localparam logic [AxilAddrW-1:0] REG_ID = 12'h000;
  localparam logic [AxilAddrW-1:0] REG_CONFIG = 12'h004;
  localparam logic [AxilAddrW-1:0] REG_CTRL = 12'h008;
  localparam logic [AxilAddrW-1:0] REG_STATUS = 12'h00c;
  localparam logic [AxilAddrW-1:0] REG_KILL_LO = 12'h010;
  localparam logic [AxilAddrW-1:0] REG_KILL_HI = 12'h014;
  localparam logic [AxilAddrW-1:0] REG_TOD_OFFSET = 12'h018;
  localparam logic [AxilAddrW-1:0] REG_TIMER_TICK = 12'h020;
  localparam logic [AxilAddrW-1:0] REG_RTO_INIT = 12'h024;
  localparam logic [AxilAddrW-1:0] REG_RTO_MIN = 12'h028;
  localparam logic [AxilAddrW-1:0] REG_RTO_MAX = 12'h02c;
  localparam logic [AxilAddrW-1:0] REG_RETRY_LIMIT = 12'h030;
  localparam logic [AxilAddrW-1:0] REG_DELACK = 12'h034;
  localparam logic [AxilAddrW-1:0] REG_KEEPALIVE_IDLE = 12'h038;
  localparam logic [AxilAddrW-1:0] REG_KEEPALIVE_INTVL = 12'h03c;
  localparam logic [AxilAddrW-1:0] REG_KEEPALIVE_PROBES = 12'h040;
  localparam logic [AxilAddrW-1:0] REG_PERSIST = 12'h044;
  localparam logic [AxilAddrW-1:0] REG_FIRE_WAIT_LIMIT = 12'h048;
  localparam logic [AxilAddrW-1:0] REG_HANDBACK_DRAIN_LIMIT = 12'h04c;
  localparam logic [AxilAddrW-1:0] REG_TS_SHIFT = 12'h050;
  localparam logic [AxilAddrW-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [AxilAddrW-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [AxilAddrW-1:0] REG_CMDQ_SPACE = 12'h068;
  localparam logic [AxilAddrW-1:0] REG_STAMP_NEXT = 12'h06c;
  localparam logic [AxilAddrW-1:0] REG_STAT_BASE = 12'h100;

  localparam logic [31:0] MzIdValue = 32'h4d5a_0100;

  // CTRL bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlKillAll = 1;

  // STATUS bits
  localparam int unsigned StatusReady = 0;
  localparam int unsigned StatusCmdqEmpty = 1;

  // IRQ bits
  localparam int unsigned IrqEvent = 0;
  localparam int unsigned IrqCmdError = 1;
  localparam int unsigned IrqDdrError = 2;
  localparam int unsigned IrqRxDrop = 3;

  // Statistics counters from REG_STAT_BASE, one word each
  typedef enum logic [4:0] {
    STAT_TX_FRAMES = 5'd0,
    STAT_TX_ABORTS = 5'd1,
    STAT_FIRES = 5'd2,
    STAT_REFUSALS = 5'd3,
    STAT_HOST_SEGS = 5'd4,
    STAT_RESENDS = 5'd5,
    STAT_RX_FRAMES = 5'd6,
    STAT_RX_BAD_CSUM = 5'd7,
    STAT_RX_NO_ROOM = 5'd8,
    STAT_RX_OOO = 5'd9,
    STAT_RX_RAW = 5'd10,
    STAT_DDR_ERRORS = 5'd11,
    STAT_CMD_ERRORS = 5'd12,
    STAT_TICKS = 5'd13,
    STAT_TICK_HOLDS = 5'd14,
    STAT_EVENTS = 5'd15
  } stat_e;

  localparam int unsigned StatCount = 16;

  // Command window regions
  localparam logic [AxiAddrW-1:0] WinCmdBase = 20'h00000;
  localparam logic [AxiAddrW-1:0] WinHbufBase = 20'h10000;

  // ---------------------------------------------------------------------------
  // Trigger bucket hashes
  // ---------------------------------------------------------------------------

  // Both hashes are XOR-only, so they fit in the stage that registers beat 0.
  // The bucket index is the low bits of the 16-bit result.
  function automatic logic [15:0] bucket_hash0(input logic [InstrW-1:0] instr);
    logic [31:0] mixed;
    mixed = instr ^ {instr[24:0], instr[31:25]} ^ {instr[12:0], instr[31:13]};
    return mixed[15:0] ^ mixed[31:16];
  endfunction

  function automatic logic [15:0] bucket_hash1(input logic [InstrW-1:0] instr);
    logic [31:0] mixed;
    mixed = instr ^ {instr[18:0], instr[31:19]} ^ {instr[6:0], instr[31:7]} ^ 32'h2545_f491;
    return {mixed[0], mixed[1], mixed[2], mixed[3], mixed[4], mixed[5], mixed[6], mixed[7],
            mixed[8], mixed[9], mixed[10], mixed[11], mixed[12], mixed[13], mixed[14],
            mixed[15]} ^ mixed[31:16];
  endfunction

endpackage
