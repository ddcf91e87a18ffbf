// Host-send queues and segmentation

module mz_sess_hsend
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    input sess_state_e state[CfgSessions],
    input mode_e mode[CfgSessions],
    input logic [15:0] mss[CfgSessions],
    input logic [31:0] peer_wnd[CfgSessions],
    input logic inst_valid,
    input sid_t inst_sid,

    // Accepted sends
    input logic send_push,
    input logic send_raw,
    input sid_t send_sid,
    input tag_t send_tag,
    input logic [HbufAddrW-1:0] send_offset,
    input logic [15:0] send_len,
    input order_t send_order,
    output logic [CfgSessions-1:0] send_room,
    output logic raw_room,

    // Conditions that can unblock a session
    input logic wake_valid,
    input sid_t wake_sid,
    input logic wake2_valid,
    input sid_t wake2_sid,
    input logic wake3_valid,
    input sid_t wake3_sid,

    // Sessions with a hit between the trigger unit's select stage and the
    // scheduler, or with a held fire taken while its message's last segment is
    // on the wire; a message of such a session does not start
    input logic [CfgSessions-1:0] hit_busy,
    input logic [CfgSessions-1:0] fire_busy,

    // Persist expiry with a window under the next segment
    input logic persist_valid,
    input sid_t persist_sid,

    // Next host segment to the builder, and its outcome
    output logic host_valid,
    output job_req_t host_req,
    output order_t host_order,
    input logic host_take,
    input logic host_res_valid,
    input logic host_res_ok,
    input logic host_res_window,
    input logic tail_end_valid,
    input sid_t tail_end_sid,

    // Next raw frame to the builder
    output logic raw_valid,
    output job_req_t raw_req,
    output order_t raw_order,
    input logic raw_take,

    // Started messages, for fires and handback
    output logic [CfgSessions-1:0] msg_started,
    output logic [CfgSessions-1:0] msg_blocked,
    // Blocked by the peer window, not by ring room or a descriptor
    output logic [CfgSessions-1:0] msg_window,
    // Started messages until their last segment has left, for the fires held behind them
    output logic [CfgSessions-1:0] msg_held,
    // Message starts offered without a hold and not yet issued, whose fires wait behind them
    output logic [CfgSessions-1:0] msg_due,
    // Committed bytes of the started message, reported when it is flushed
    input logic [15:0] msg_flush_bytes[CfgSessions],

    // Flush of queued sends at handback
    input  logic  flush_req,
    input  sid_t  flush_sid,
    output logic  flush_busy,
    output logic  flush_done_valid,
    output done_t flush_done,
    input  logic  flush_done_ready
);
  localparam int unsigned SessIdxW = $clog2(CfgSessions);
  localparam int unsigned QueueDepth = CfgSessions * SendPerSession;
  localparam int unsigned QueueAddrW = $clog2(QueueDepth);
  localparam int unsigned TailW = $clog2(FlightDepth + 1);

  // A TLS message is sent as one record, so its wire length carries the overhead
  typedef struct packed {
    tag_t tag;
    logic [HbufAddrW-1:0] offset;
    logic [15:0] len;
    logic [15:0] wire_len;
    logic tls;
    order_t order;
  } send_entry_t;

  typedef struct packed {
    tag_t tag;
    logic [HbufAddrW-1:0] offset;
    logic [15:0] len;
    order_t order;
  } raw_entry_t;

  typedef enum logic [2:0] {
    EV_IDLE,
    EV_READ,
    EV_SEL,
    EV_FORM,
    EV_OFFER,
    EV_WAIT
  } eval_state_e;

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_READ,
    FL_DATA,
    FL_PUSH
  } flush_state_e;

  eval_state_e ev_state;
  flush_state_e fl_state;

  logic [SendPtrW:0] wr_ptr[CfgSessions];
  logic [SendPtrW:0] rd_ptr[CfgSessions];
  logic [CfgSessions-1:0] queue_nonempty;
  // Last segments issued and not yet ended, per session
  logic [TailW-1:0] tails[CfgSessions];

  tag_t msg_tag[CfgSessions];
  logic [HbufAddrW-1:0] msg_offset[CfgSessions];
  logic [15:0] msg_left[CfgSessions];
  logic [15:0] msg_total[CfgSessions];
  logic [15:0] msg_sent[CfgSessions];
  logic [CfgSessions-1:0] msg_tls;
  // Bytes of the current mss segment still to go after a persist piece
  logic [15:0] msg_rest[CfgSessions];
  order_t msg_order[CfgSessions];

  logic ram_we;
  logic [QueueAddrW-1:0] ram_waddr;
  send_entry_t ram_wdata;
  logic ram_re;
  logic [QueueAddrW-1:0] ram_raddr;
  logic [$bits(send_entry_t)-1:0] ram_rword;
  send_entry_t ram_rdata;

  localparam int unsigned ConfirmDelay = 3;
  localparam int unsigned GroupSize = (CfgSessions < 8) ? CfgSessions : 8;
  localparam int unsigned GroupCount = CfgSessions / GroupSize;
  localparam int unsigned MemberW = (GroupSize > 1) ? $clog2(GroupSize) : 1;

  logic [CfgSessions-1:0] pending;
  logic [CfgSessions-1:0] pending_q;
  logic [CfgSessions-1:0] rr_mask;
  logic [CfgSessions-1:0] rr_req;
  logic [GroupCount-1:0] group_any;
  logic [GroupCount-1:0][MemberW-1:0] group_first;
  logic [SessIdxW-1:0] rr_ptr;
  logic pick_any;
  logic [SessIdxW-1:0] pick;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic start_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic host_offer;
  logic seg_issued;
  logic [1:0] confirm_wait;
  logic [1:0] wait_next;
  logic hold_next;
  logic start_next;
  logic start_block;
  logic start_open;
  logic start_result;
  sid_t ev_sid;
  logic [15:0] seg_len;
  logic [15:0] seg_full;
  logic [15:0] seg_total;
  logic [15:0] seg_sent;
  logic seg_tls;
  logic [15:0] seg_len_msg;
  logic seg_start;
  logic seg_cut;
  logic [HbufAddrW-1:0] seg_offset;
  tag_t seg_tag;
  order_t seg_order;
  logic sel_started;
  logic [15:0] sel_left;
  logic [15:0] sel_total;
  logic [15:0] sel_sent;
  logic sel_tls;
  logic [15:0] sel_rest;
  logic sel_persist;
  logic [15:0] sel_mss;
  logic [31:0] sel_wnd;
  logic [HbufAddrW-1:0] sel_offset;
  tag_t sel_tag;
  order_t sel_order;
  logic [15:0] ev_sent;
  logic [CfgSessions-1:0] persist_go;
  logic ev_woken;
  logic [15:0] ev_full;
  logic ev_wake;

  sid_t fl_sid;
  logic fl_msg;

  logic push_tls;

  raw_entry_t raw_mem[RawDepth];
  logic [$clog2(RawDepth):0] raw_wr;
  logic [$clog2(RawDepth):0] raw_rd;

  // Session queues in RAM, SendPerSession entries each
  assign ram_we = send_push && !send_raw;
  assign ram_waddr = QueueAddrW'({send_sid[SessIdxW-1:0], wr_ptr[send_sid][SendPtrW-1:0]});
  assign push_tls = (mode[send_sid] != MODE_TCP);
  assign ram_wdata = '{
          tag: send_tag,
          offset: send_offset,
          len: send_len,
          wire_len: push_tls ? send_len + 16'(TlsOverhead) : send_len,
          tls: push_tls,
          order: send_order
      };
  assign ram_re = (fl_state == FL_READ) || (ev_state == EV_READ && fl_state == FL_IDLE);
  assign ram_raddr = (fl_state == FL_READ) ?
      QueueAddrW'({fl_sid[SessIdxW-1:0], rd_ptr[fl_sid][SendPtrW-1:0]}) :
      QueueAddrW'({ev_sid[SessIdxW-1:0], rd_ptr[ev_sid][SendPtrW-1:0]});

  mz_ram_1r1w #(
      .Depth(QueueDepth),
      .Width($bits(send_entry_t))
  ) u_queue (
      .clk(clk),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rword)
  );

  assign ram_rdata = send_entry_t'(ram_rword);

  // Queue state per session
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      queue_nonempty[s] = (wr_ptr[s] != rd_ptr[s]);
      send_room[s] = ((wr_ptr[s] - rd_ptr[s]) != (SendPtrW + 1)'(SendPerSession));
      pending[s] = !msg_blocked[s] && (fl_state == FL_IDLE || fl_sid != sid_t'(s)) &&
          ((msg_started[s] && (state[s] == SESS_ACTIVE || state[s] == SESS_DRAIN)) ||
           (queue_nonempty[s] && state[s] == SESS_ACTIVE));
    end
  end

  // Register the pending sessions and the round-robin mask. A session picked
  // from a stale bit is checked again before its entry is read.
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_q <= '0;
      rr_mask   <= '1;
    end else begin
      pending_q <= pending;
      for (int s = 0; s < CfgSessions; s++) begin
        rr_mask[s] <= SessIdxW'(s) >= rr_ptr;
      end
    end
  end

  // Round-robin pick in two levels, a group of eight and a member
  assign rr_req = ((pending_q & rr_mask) != '0) ? (pending_q & rr_mask) : pending_q;

  always_comb begin
    for (int g = 0; g < GroupCount; g++) begin
      group_any[g]   = rr_req[g*GroupSize+:GroupSize] != '0;
      group_first[g] = '0;
      for (int m = GroupSize - 1; m >= 0; m--) begin
        if (rr_req[g*GroupSize+m]) begin
          group_first[g] = MemberW'(m);
        end
      end
    end
    pick_any = group_any != '0;
    pick = '0;
    for (int g = GroupCount - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        pick = SessIdxW'(g * GroupSize) + SessIdxW'(group_first[g]);
      end
    end
  end

  // Confirm a message start four cycles after its queue entry is read, and hold it while
  // a hit of its session is on its way. A hit is named here from the fourth cycle after
  // its tick's last beat, so every tick taken up to the cycle of the read goes first.
  // The hold ends for good in the first cycle that offers the start, because a hit seen
  // later must wait behind the message even when another job takes the scheduler first.
  assign start_open = host_offer && host_req.msg_start && !start_block;

  always_comb begin
    hold_next  = (hit_busy[ev_sid] || fire_busy[ev_sid]) && !start_open && !msg_due[ev_sid];
    start_next = (ev_state == EV_FORM) ? seg_start : host_req.msg_start;
    if (ev_state == EV_READ) begin
      wait_next = 2'(ConfirmDelay);
    end else if (confirm_wait != '0) begin
      wait_next = confirm_wait - 1'b1;
    end else begin
      wait_next = '0;
    end
  end

  // Register the hold of the offer as well, so that the scheduler reads a flop
  always_ff @(posedge clk) begin
    if (rst) begin
      start_hold   <= 1'b0;
      confirm_wait <= '0;
      start_block  <= 1'b0;
    end else begin
      start_hold   <= hold_next;
      confirm_wait <= wait_next;
      start_block  <= start_next && (hold_next || wait_next != '0);
    end
  end

  assign host_valid = host_offer && !start_block;

  // Sample the evaluated session while its queue entry is read, so that the
  // segment is sized from registers
  always_ff @(posedge clk) begin
    sel_started <= msg_started[ev_sid];
    sel_left <= msg_left[ev_sid];
    sel_total <= msg_total[ev_sid];
    sel_sent <= msg_sent[ev_sid];
    sel_tls <= msg_tls[ev_sid];
    sel_rest <= msg_rest[ev_sid];
    sel_persist <= persist_go[ev_sid];
    sel_mss <= mss[ev_sid];
    sel_wnd <= peer_wnd[ev_sid];
    sel_offset <= msg_offset[ev_sid];
    sel_tag <= msg_tag[ev_sid];
    sel_order <= msg_order[ev_sid];
  end

  // Register the started message or the queue entry, whichever goes next
  always_ff @(posedge clk) begin
    if (ev_state == EV_SEL) begin
      seg_start <= !sel_started;
      seg_total <= sel_started ? sel_left : ram_rdata.wire_len;
      seg_sent <= sel_started ? sel_sent : '0;
      seg_tls <= sel_started ? sel_tls : ram_rdata.tls;
      seg_len_msg <= sel_started ? sel_total : ram_rdata.len;
      seg_offset <= sel_started ? sel_offset : ram_rdata.offset;
      seg_tag <= sel_started ? sel_tag : ram_rdata.tag;
      seg_order <= sel_started ? sel_order : ram_rdata.order;
      seg_cut <= sel_started && sel_persist;
    end
  end

  // Size the next segment. After a persist expiry the next segment of a
  // started message is cut to a small window, and its rest goes next.
  always_comb begin
    seg_full = (seg_total > sel_mss) ? sel_mss : seg_total;
    if (!seg_start && sel_rest != '0) begin
      seg_full = sel_rest;
    end
    seg_len = seg_full;
    if (seg_cut && sel_wnd != '0 && sel_wnd < 32'(seg_full)) begin
      seg_len = 16'(sel_wnd);
    end
  end

  // Register the persist expiry, whose window test reads a session's window
  logic persist_q_valid;
  sid_t persist_q_sid;

  always_ff @(posedge clk) begin
    if (rst) begin
      persist_q_valid <= 1'b0;
    end else begin
      persist_q_valid <= persist_valid;
    end
    persist_q_sid <= persist_sid;
  end

  // A wake during the evaluation keeps a failed segment from blocking, because
  // the check may have used the state from before the wake
  assign ev_wake = (wake_valid && wake_sid == ev_sid) || (wake2_valid && wake2_sid == ev_sid) ||
      (wake3_valid && wake3_sid == ev_sid) || (persist_q_valid && persist_q_sid == ev_sid);

  always_ff @(posedge clk) begin
    if (rst || ev_state == EV_IDLE) begin
      ev_woken <= 1'b0;
    end else if (ev_wake) begin
      ev_woken <= 1'b1;
    end
  end

  // Evaluate one session at a time
  always_ff @(posedge clk) begin
    if (rst) begin
      ev_state <= EV_IDLE;
      ev_sid <= '0;
      rr_ptr <= '0;
      host_offer <= 1'b0;
    end else begin
      case (ev_state)
        EV_IDLE: begin
          if (pick_any) begin
            ev_sid   <= sid_t'(pick);
            rr_ptr   <= (32'(pick) == CfgSessions - 1) ? '0 : pick + 1'b1;
            ev_state <= EV_READ;
          end
        end
        EV_READ: begin
          if (!pending[ev_sid]) begin
            ev_state <= EV_IDLE;
          end else if (fl_state == FL_IDLE) begin
            ev_state <= EV_SEL;
          end
        end
        EV_SEL: begin
          ev_state <= EV_FORM;
        end
        EV_FORM: begin
          host_offer <= 1'b1;
          host_req <= '0;
          ev_full <= seg_full;
          host_req.kind <= JOB_HOST_SEG;
          host_req.sid <= ev_sid;
          ev_sent <= seg_sent;
          host_req.len <= seg_len;
          host_req.msg_len <= seg_total;
          host_req.msg_total <= seg_len_msg;
          host_req.tls <= seg_tls;
          if (seg_tls) begin
            host_req.rec_off <= RecBytesW'(seg_sent);
            host_req.rec_len <= RecBytesW'(seg_len_msg);
          end
          host_req.hbuf_offset <= seg_offset;
          host_req.tag <= seg_tag;
          host_req.msg_start <= seg_start;
          host_order <= seg_order;
          host_req.msg_last <= (seg_total <= seg_len);
          ev_state <= EV_OFFER;
        end
        EV_OFFER: begin
          // Withdraw an offer whose session stopped or got new window facts
          if (host_take) begin
            host_offer <= 1'b0;
            ev_state   <= EV_WAIT;
          end else if (!pending[ev_sid] || (wake_valid && wake_sid == ev_sid)) begin
            host_offer <= 1'b0;
            ev_state   <= EV_IDLE;
          end
        end
        default: begin
          if (host_res_valid) begin
            ev_state <= EV_IDLE;
          end
        end
      endcase
    end
  end

  // Keep the fires of an offered start behind it until its first segment has a result. A
  // withdrawn offer stays due while its session is pending, so that the next offer is not
  // held again.
  assign start_result = ev_state == EV_WAIT && host_res_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      msg_due <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        msg_due[s] <= pending[s] && (msg_due[s] || (start_open && ev_sid == sid_t'(s))) &&
            !(start_result && ev_sid == sid_t'(s)) && !(inst_valid && inst_sid == sid_t'(s));
      end
    end
  end

  // Progress of the started message. These registers hold data only and take no reset,
  // so that reset stays off their enables.
  assign seg_issued = ev_state == EV_WAIT && host_res_valid && host_res_ok;

  always_ff @(posedge clk) begin
    if (seg_issued) begin
      if (host_req.msg_start) begin
        msg_tag[ev_sid]   <= host_req.tag;
        msg_order[ev_sid] <= host_order;
        msg_total[ev_sid] <= host_req.msg_total;
        msg_tls[ev_sid]   <= host_req.tls;
      end
      msg_rest[ev_sid] <= ev_full - host_req.len;
      // A TLS segment names the start of its message, the frame builder
      // finds its bytes from the record offset
      if (!host_req.tls) begin
        msg_offset[ev_sid] <= host_req.hbuf_offset + HbufAddrW'(host_req.len);
      end else begin
        msg_offset[ev_sid] <= host_req.hbuf_offset;
      end
      msg_left[ev_sid] <= host_req.msg_len - host_req.len;
      msg_sent[ev_sid] <= ev_sent + host_req.len;
    end
  end

  // Message progress and blocking
  always_ff @(posedge clk) begin
    if (rst) begin
      msg_started <= '0;
      msg_blocked <= '0;
      msg_window <= '0;
      msg_held <= '0;
      persist_go <= '0;
      for (int s = 0; s < CfgSessions; s++) begin
        wr_ptr[s] <= '0;
        rd_ptr[s] <= '0;
        tails[s]  <= '0;
      end
    end else begin
      // Count the last segments between their issue and their end
      for (int s = 0; s < CfgSessions; s++) begin
        logic up;
        logic down;
        up   = seg_issued && host_req.msg_last && ev_sid == sid_t'(s);
        down = tail_end_valid && tail_end_sid == sid_t'(s) && tails[s] != '0;
        if (up && !down) begin
          tails[s] <= tails[s] + 1'b1;
        end else if (down && !up) begin
          tails[s] <= tails[s] - 1'b1;
        end
      end

      if (ram_we) begin
        wr_ptr[send_sid] <= wr_ptr[send_sid] + 1'b1;
      end

      // Release the fires behind the last segment at its end, unless the next message
      // of the session has started since. A one-segment message issued while the last
      // segment ahead is on the wire has a last segment of its own, which must end too.
      if (tail_end_valid && !msg_started[tail_end_sid] && tails[tail_end_sid] <= TailW'(1)) begin
        msg_held[tail_end_sid] <= 1'b0;
      end

      // Segment issued: start or advance the message
      if (seg_issued) begin
        if (host_req.msg_start) begin
          rd_ptr[ev_sid] <= rd_ptr[ev_sid] + 1'b1;
        end
        msg_started[ev_sid] <= !host_req.msg_last;
        msg_held[ev_sid] <= 1'b1;
        persist_go[ev_sid] <= 1'b0;
      end
      if (ev_state == EV_WAIT && host_res_valid && !host_res_ok && !ev_woken && !ev_wake) begin
        msg_blocked[ev_sid] <= 1'b1;
        msg_window[ev_sid]  <= host_res_window;
      end

      // Flush pops the queue and drops the started message
      if (fl_state == FL_PUSH && flush_done_ready) begin
        if (fl_msg) begin
          msg_started[fl_sid] <= 1'b0;
          msg_held[fl_sid] <= 1'b0;
        end else begin
          rd_ptr[fl_sid] <= rd_ptr[fl_sid] + 1'b1;
        end
      end

      if (wake_valid) begin
        msg_blocked[wake_sid] <= 1'b0;
        msg_window[wake_sid]  <= 1'b0;
      end
      if (wake2_valid) begin
        msg_blocked[wake2_sid] <= 1'b0;
        msg_window[wake2_sid]  <= 1'b0;
      end
      if (wake3_valid) begin
        msg_blocked[wake3_sid] <= 1'b0;
        msg_window[wake3_sid]  <= 1'b0;
      end
      if (persist_q_valid) begin
        msg_blocked[persist_q_sid] <= 1'b0;
        msg_window[persist_q_sid]  <= 1'b0;
        persist_go[persist_q_sid]  <= 1'b1;
      end
      if (inst_valid) begin
        tails[inst_sid] <= '0;
        msg_started[inst_sid] <= 1'b0;
        msg_blocked[inst_sid] <= 1'b0;
        msg_window[inst_sid] <= 1'b0;
        msg_held[inst_sid] <= 1'b0;
        persist_go[inst_sid] <= 1'b0;
        rd_ptr[inst_sid] <= wr_ptr[inst_sid];
      end
    end
  end


  // Complete every queued send of a handed-back session
  always_ff @(posedge clk) begin
    if (rst) begin
      fl_state <= FL_IDLE;
      fl_sid <= '0;
      fl_msg <= 1'b0;
      flush_done_valid <= 1'b0;
    end else begin
      case (fl_state)
        FL_IDLE: begin
          if (flush_req) begin
            fl_sid   <= flush_sid;
            fl_state <= FL_READ;
          end
        end
        FL_READ: begin
          if (msg_started[fl_sid]) begin
            fl_msg <= 1'b1;
            flush_done_valid <= 1'b1;
            flush_done.tag <= msg_tag[fl_sid];
            flush_done.detail <= 64'(msg_flush_bytes[fl_sid]);
            fl_state <= FL_PUSH;
          end else if (queue_nonempty[fl_sid]) begin
            fl_msg   <= 1'b0;
            fl_state <= FL_DATA;
          end else begin
            fl_state <= FL_IDLE;
          end
        end
        FL_DATA: begin
          flush_done_valid <= 1'b1;
          flush_done.tag <= ram_rdata.tag;
          flush_done.detail <= '0;
          fl_state <= FL_PUSH;
        end
        default: begin
          if (flush_done_ready) begin
            flush_done_valid <= 1'b0;
            fl_state <= FL_READ;
          end
        end
      endcase
    end
  end

  assign flush_done.opcode = OP_HOST_SEND;
  assign flush_done.status = ST_HANDED_BACK;
  assign flush_busy = (fl_state != FL_IDLE);

  // Raw frames in command order
  always_ff @(posedge clk) begin
    if (rst) begin
      raw_wr <= '0;
      raw_rd <= '0;
    end else begin
      if (send_push && send_raw) begin
        raw_wr <= raw_wr + 1'b1;
      end
      if (raw_take) begin
        raw_rd <= raw_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_push && send_raw) begin
      raw_mem[raw_wr[$clog2(RawDepth)-1:0]] <=
          '{tag: send_tag, offset: send_offset, len: send_len, order: send_order};
    end
  end

  assign raw_room  = ((raw_wr - raw_rd) != ($clog2(RawDepth) + 1)'(RawDepth));
  assign raw_valid = (raw_wr != raw_rd);
  assign raw_order = raw_mem[raw_rd[$clog2(RawDepth)-1:0]].order;

  always_comb begin
    raw_req = '0;
    raw_req.kind = JOB_RAW;
    raw_req.hbuf_offset = raw_mem[raw_rd[$clog2(RawDepth)-1:0]].offset;
    raw_req.len = raw_mem[raw_rd[$clog2(RawDepth)-1:0]].len;
    raw_req.tag = raw_mem[raw_rd[$clog2(RawDepth)-1:0]].tag;
  end
endmodule
