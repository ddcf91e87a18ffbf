// Session install and handback control

module mz_sess_ctl
  import mz_pkg::*;
  import mz_sess_pkg::*;
#(
    // Low bits of a ring write response kept per session
    localparam int unsigned RespW = 16
) (
    input logic clk,
    input logic rst,

    mz_cmd_if.dst cmd,
    input logic [15:0] timer_tick,
    input logic [31:0] drain_limit,
    input logic [CfgSessions-1:0] install_block,

    output sess_state_e state[CfgSessions],
    output logic [CfgSessions-1:0] sess_active,
    output logic [CfgSessions-1:0] sess_live,
    output gen_t gen[CfgSessions],

    // Table write and broadcast of an install or handback
    output logic inst_valid,
    output sid_t inst_sid,
    output logic [CmdMaxWords-1:0][AxiDataW-1:0] inst_words,
    mz_install_if.src install,

    // Keys of a TLS install, complete once the cipher reports them ready
    mz_aes_key_if.src key,

    // Sends to the host-send queues
    output logic send_push,
    output logic send_raw,
    output sid_t send_sid,
    output tag_t send_tag,
    output logic [HbufAddrW-1:0] send_offset,
    output logic [15:0] send_len,
    output order_t send_order,
    input logic [CfgSessions-1:0] send_room,
    input logic raw_room,

    // Handback requests from the timers
    input logic tmr_hb_valid,
    input sid_t tmr_hb_sid,
    input handback_reason_e tmr_hb_reason,

    // Session facts for the handback report
    input logic [CfgSessions-1:0] msg_started,
    input logic [CfgSessions-1:0] msg_open,
    input logic [15:0] msg_sent_bytes[CfgSessions],
    input logic [CfgSessions-1:0] flight_busy,
    input logic ring_resp_valid,
    input sid_t ring_resp_sid,
    input logic [RespW-1:0] ring_resp_low,
    input logic [CfgSessions-1:0] ring_rd_busy,
    input seq_t com_nxt[CfgSessions],
    input rec_t com_rec[CfgSessions],
    input mode_e mode[CfgSessions],
    input logic [3:0] peer_wscale[CfgSessions],
    input seq_t snd_una[CfgSessions],
    input logic [31:0] peer_wnd[CfgSessions],
    input seq_t rcv_nxt[CfgSessions],
    input logic [31:0] ts_recent[CfgSessions],

    // Flush of queued sends
    output logic flush_req,
    output sid_t flush_sid,
    input  logic flush_busy,

    // Completions and the HANDBACK event
    output logic cmd_done_valid,
    output done_t cmd_done,
    input logic cmd_done_ready,
    output logic hb_done_valid,
    output done_t hb_done,
    input logic hb_done_ready,
    output logic hb_evt_valid,
    output logic [1:0][EvtDataW-1:0] hb_evt_beats,
    input logic hb_evt_ready
);
  localparam int unsigned SessIdxW = $clog2(CfgSessions);

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_EVAL,
    CMD_WRITE,
    CMD_BCAST,
    CMD_KEY,
    CMD_KEY_WAIT,
    CMD_DONE
  } cmd_state_e;

  typedef enum logic [2:0] {
    HB_IDLE,
    HB_FLUSH,
    HB_SETTLE,
    HB_FORM,
    HB_EVENT,
    HB_BCAST,
    HB_DONE
  } hb_state_e;

  cmd_state_e cmd_state;
  hb_state_e hb_state;

  logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
  cmd_head_t head;
  cmd_install_w0_t w0;
  cmd_install_w2_t w2;
  cmd_install_w3_t w3;
  cmd_install_w6_t w6;
  cmd_install_w7_t w7;
  cmd_send_t send_word;
  cmd_handback_t hb_word;
  status_e status;
  logic status_final;
  logic host_hb;
  order_t order_next;

  logic [CfgSessions-1:0] installed_once;
  logic [CfgSessions-1:0] hb_cmd;
  tag_t hb_tag[CfgSessions];
  handback_reason_e hb_reason[CfgSessions];
  logic [31:0] deadline[CfgSessions];
  // A drain that met a started message waits until the peer holds all of it
  logic [CfgSessions-1:0] drain_msg;
  logic [CfgSessions-1:0] all_acked;
  logic [CfgSessions-1:0] drain_done;

  logic [15:0] tick_cycles;
  logic [31:0] tick_count;
  logic [15:0] tick_last;
  logic tick_always;
  logic [SessIdxW-1:0] sweep;

  logic [RespW-1:0] resp_low[CfgSessions];
  logic [CfgSessions-1:0] ring_idle;
  logic [CfgSessions-1:0] stop_ready;
  logic stop_any;
  logic [SessIdxW-1:0] stop_first;
  sid_t hb_sid;
  logic bcast_cmd;

  logic [DdrAddrW-1:0] ring_mask;
  logic [HbufAddrW:0] send_end;

  evt_handback_b0_t hb_b0;
  evt_handback_b1_t hb_b1;
  logic [15:0] hb_partial;
  logic hb_rec_used;
  logic [31:0] limit;
  logic [31:0] drain_end;
  logic host_hb_valid;
  sid_t host_hb_sid;
  tag_t host_hb_tag;
  logic timer_hb_valid;
  handback_reason_e timer_hb_reason;
  logic [CfgSessions-1:0] timer_hb_hot;
  logic timer_hb_fin;

  // State of the session being handed back, sampled every cycle
  logic flush_seen;
  logic sel_started;
  logic sel_tls;
  logic [15:0] sel_sent;
  handback_reason_e sel_reason;
  seq_t sel_com_nxt;
  seq_t sel_una;
  seq_t sel_rcv_nxt;
  rec_t sel_com_rec;
  logic [31:0] sel_ts_recent;
  logic [15:0] sel_peer_wnd;

  assign head = cmd_head_t'(words[0]);
  assign w0 = cmd_install_w0_t'(words[0]);
  assign w2 = cmd_install_w2_t'(words[2]);
  assign w3 = cmd_install_w3_t'(words[3]);
  assign w6 = cmd_install_w6_t'(words[6]);
  assign w7 = cmd_install_w7_t'(words[7]);
  assign send_word = cmd_send_t'(words[0]);
  assign hb_word = cmd_handback_t'(words[0]);
  assign ring_mask = DdrAddrW'((41'd1 << w7.ring_log2[5:0]) - 41'd1);
  assign send_end = (HbufAddrW + 1)'(send_word.hbuf_offset) + (HbufAddrW + 1)'(send_word.len);

  assign cmd.ready = (cmd_state == CMD_IDLE);

  // Check a command and pick its outcome
  always_comb begin
    status = ST_OK;
    status_final = 1'b1;
    host_hb = 1'b0;
    case (head.opcode)
      OP_SESS_INSTALL: begin
        if (32'(w0.sid) >= CfgSessions || w0.mode == mode_e'(2'd3) || w0.mss == '0 ||
            w0.mss > 16'(MaxMss) || w0.peer_wscale > 4'd14 || w7.ring_log2 < 8'd12 ||
            w7.ring_log2 > 8'd30 || (w7.ring_base & ring_mask) != '0) begin
          status = ST_BAD_FIELD;
        end else if (state[w0.sid] != SESS_FREE) begin
          status = ST_SESS_ACTIVE;
        end else if (install_block[w0.sid]) begin
          status = ST_BUSY;
        end else begin
          status_final = 1'b0;
        end
      end
      OP_SESS_HANDBACK: begin
        if (32'(hb_word.sid) >= CfgSessions) begin
          status = ST_BAD_FIELD;
        end else if (state[hb_word.sid] == SESS_FREE) begin
          status = ST_NO_SESSION;
        end else if (hb_cmd[hb_word.sid]) begin
          status = ST_BUSY;
        end else begin
          status_final = 1'b0;
          host_hb = 1'b1;
        end
      end
      OP_HOST_SEND: begin
        if (send_word.len == '0 || send_end > (HbufAddrW + 1)'(CfgHostBufBytes)) begin
          status = ST_BAD_LENGTH;
        end else if (32'(send_word.sid) >= CfgSessions) begin
          status = ST_BAD_FIELD;
        end else if (!installed_once[send_word.sid]) begin
          status = ST_NO_SESSION;
        end else if (state[send_word.sid] != SESS_ACTIVE) begin
          status = ST_HANDED_BACK;
        end else if (mode[send_word.sid] != MODE_TCP && send_word.len > 16'(TlsMaxBody)) begin
          status = ST_BAD_LENGTH;
        end else if (!send_room[send_word.sid]) begin
          status = ST_BUSY;
        end else begin
          status_final = 1'b0;
        end
      end
      OP_RAW_SEND: begin
        if (send_word.len < 16'd14 || send_word.len > 16'(MaxRawFrame) ||
            send_end > (HbufAddrW + 1)'(CfgHostBufBytes)) begin
          status = ST_BAD_LENGTH;
        end else if (!raw_room) begin
          status = ST_BUSY;
        end else begin
          status_final = 1'b0;
        end
      end
      default: status = ST_BAD_OPCODE;
    endcase
  end

  // Command sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_state <= CMD_IDLE;
      cmd_done_valid <= 1'b0;
      send_push <= 1'b0;
      inst_valid <= 1'b0;
      order_next <= '0;
    end else begin
      send_push  <= 1'b0;
      inst_valid <= 1'b0;
      if (cmd_done_valid && cmd_done_ready) begin
        cmd_done_valid <= 1'b0;
      end
      case (cmd_state)
        CMD_IDLE: begin
          if (cmd.valid) begin
            cmd_state <= CMD_EVAL;
          end
        end
        CMD_EVAL: begin
          cmd_done.tag <= head.tag;
          cmd_done.opcode <= head.opcode;
          cmd_done.status <= status;
          cmd_done.detail <= '0;
          if (status_final) begin
            cmd_state <= CMD_DONE;
          end else if (head.opcode == OP_SESS_INSTALL) begin
            inst_valid <= 1'b1;
            cmd_state  <= CMD_WRITE;
          end else if (head.opcode == OP_SESS_HANDBACK) begin
            cmd_state <= CMD_IDLE;
          end else begin
            send_push  <= 1'b1;
            order_next <= order_next + 1'b1;
            cmd_state  <= CMD_IDLE;
          end
        end
        CMD_WRITE: begin
          cmd_state <= CMD_BCAST;
        end
        CMD_BCAST: begin
          cmd_done.detail <= 64'(gen[w0.sid]);
          cmd_state <= (w0.mode == MODE_TCP) ? CMD_DONE : CMD_KEY;
        end
        CMD_KEY: begin
          if (key.ready) begin
            cmd_state <= CMD_KEY_WAIT;
          end
        end
        CMD_KEY_WAIT: begin
          if (key.done && (key.done_sid == w0.sid)) begin
            cmd_state <= CMD_DONE;
          end
        end
        default: begin
          if (!cmd_done_valid || cmd_done_ready) begin
            cmd_done_valid <= 1'b1;
            cmd_state <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  // Hold the command words
  always_ff @(posedge clk) begin
    if (cmd_state == CMD_IDLE && cmd.valid) begin
      words <= cmd.words;
    end
  end

  assign inst_sid = w0.sid;
  assign inst_words = words;
  assign send_raw = (head.opcode == OP_RAW_SEND);
  assign send_sid = send_word.sid;
  assign send_tag = send_word.tag;
  assign send_offset = send_word.hbuf_offset;
  assign send_len = send_word.len;
  assign send_order = order_next;

  // Session keys, IV and first record for the cipher
  assign key.valid = (cmd_state == CMD_KEY);
  assign key.sid = w0.sid;
  assign key.gen = gen[w0.sid];
  assign key.mode = w0.mode;
  assign key.key = {words[5], words[4]};
  assign key.iv = w6.iv;
  assign key.rec = w3.rec_seq;

  // Add the drain limit by carry select, because a 32-bit ripple add misses the clock
  function automatic logic [31:0] add_split(logic [31:0] left, logic [31:0] right);
    logic [16:0] lower;
    logic [15:0] upper_plain;
    logic [15:0] upper_carry;
    lower = 17'(left[15:0]) + 17'(right[15:0]);
    upper_plain = left[31:16] + right[31:16];
    upper_carry = left[31:16] + right[31:16] + 16'd1;
    return {lower[16] ? upper_carry : upper_plain, lower[15:0]};
  endfunction

  // Count timer ticks for the drain limit
  always_ff @(posedge clk) begin
    limit <= drain_limit;
    drain_end <= add_split(tick_count, limit);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      host_hb_valid <= 1'b0;
    end else begin
      host_hb_valid <= cmd_state == CMD_EVAL && host_hb;
    end
    host_hb_sid <= hb_word.sid;
    host_hb_tag <= hb_word.tag;
  end

  // Register the timers' handback requests before they select a session
  always_ff @(posedge clk) begin
    if (rst) begin
      timer_hb_valid <= 1'b0;
    end else begin
      timer_hb_valid <= tmr_hb_valid;
    end
    timer_hb_reason <= tmr_hb_reason;
    timer_hb_hot <= CfgSessions'(1) << tmr_hb_sid;
    timer_hb_fin <= (tmr_hb_reason == HB_FIN);
  end

  // Register the last cycle of a tick on entry, so that the count is compared with
  // a register alone. A period of 0 ticks in every cycle.
  always_ff @(posedge clk) begin
    tick_last   <= timer_tick - 16'd1;
    tick_always <= (timer_tick == '0);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_cycles <= '0;
      tick_count <= '0;
      sweep <= '0;
    end else begin
      if (tick_always || tick_cycles >= tick_last) begin
        tick_cycles <= '0;
        tick_count  <= tick_count + 1'b1;
      end else begin
        tick_cycles <= tick_cycles + 1'b1;
      end
      sweep <= (32'(sweep) == CfgSessions - 1) ? '0 : sweep + 1'b1;
    end
  end

  // Sessions whose every committed byte is acknowledged, and drains that may end. A
  // drain end seen a cycle late is safe, because the handback still waits for every
  // frame in flight.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      all_acked[s]  <= snd_una[s] == com_nxt[s];
      drain_done[s] <= !msg_started[s] && !flight_busy[s] && (!drain_msg[s] || all_acked[s]);
    end
  end

  // Keep the low half of each session's last ring write response. What a session has
  // committed and DDR has not answered stays below 32 KiB (the ring write FIFO and 16
  // bursts of at most one segment), so the low half decides whether it meets snd_nxt.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (inst_valid && inst_sid == sid_t'(s)) begin
        resp_low[s] <= RespW'(w2.snd_nxt);
      end else if (ring_resp_valid && ring_resp_sid == sid_t'(s)) begin
        resp_low[s] <= ring_resp_low;
      end
    end
  end

  // Sessions with every ring write answered and no resend read outstanding
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      ring_idle[s] <= resp_low[s] == RespW'(com_nxt[s]) && !ring_rd_busy[s];
    end
  end

  // Pick a stopped session with nothing left on the wire or in DDR
  always_comb begin
    stop_any   = 1'b0;
    stop_first = '0;
    for (int s = CfgSessions - 1; s >= 0; s--) begin
      stop_ready[s] = (state[s] == SESS_STOP) && !flight_busy[s] && ring_idle[s];
      if (stop_ready[s]) begin
        stop_any   = 1'b1;
        stop_first = SessIdxW'(s);
      end
    end
  end

  // Session states with their active and live bits, generations and handback requests
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < CfgSessions; s++) begin
        state[s] <= SESS_FREE;
        gen[s] <= '0;
        hb_reason[s] <= HB_HOST;
      end
      sess_active <= '0;
      sess_live <= '0;
      installed_once <= '0;
      hb_cmd <= '0;
      drain_msg <= '0;
    end else begin
      // Install
      if (inst_valid) begin
        state[inst_sid] <= SESS_ACTIVE;
        sess_active[inst_sid] <= 1'b1;
        sess_live[inst_sid] <= 1'b1;
        gen[inst_sid] <= gen[inst_sid] + 1'b1;
        installed_once[inst_sid] <= 1'b1;
      end

      // Host request, a cycle after its decode: finish a started message first
      if (host_hb_valid) begin
        hb_cmd[host_hb_sid] <= 1'b1;
        if (state[host_hb_sid] == SESS_ACTIVE) begin
          state[host_hb_sid] <= SESS_DRAIN;
          sess_active[host_hb_sid] <= 1'b0;
          hb_reason[host_hb_sid] <= HB_HOST;
          drain_msg[host_hb_sid] <= msg_started[host_hb_sid] || flight_busy[host_hb_sid];
        end
      end

      // Timer request: FIN drains, every other reason stops at once. Each session
      // reads its own state under the decoded request, so no state is selected by
      // the request's session.
      for (int s = 0; s < CfgSessions; s++) begin
        if (timer_hb_valid && timer_hb_hot[s] && state[s] != SESS_FREE) begin
          if (timer_hb_fin) begin
            if (state[s] == SESS_ACTIVE) begin
              state[s] <= SESS_DRAIN;
              sess_active[s] <= 1'b0;
              hb_reason[s] <= HB_FIN;
              drain_msg[s] <= msg_started[s] || flight_busy[s];
            end
          end else if (state[s] != SESS_STOP) begin
            state[s] <= SESS_STOP;
            sess_active[s] <= 1'b0;
            sess_live[s] <= 1'b0;
            hb_reason[s] <= timer_hb_reason;
          end
        end
      end

      // Drain sweep: stop once the message has left and, if one was started at the
      // handback, once the peer has acknowledged every byte, or when the limit passes.
      // A lost last segment is resent meanwhile, so the peer never holds part of a
      // record.
      if (state[sweep] == SESS_DRAIN && !(timer_hb_valid && timer_hb_hot[sweep])) begin
        if (drain_done[sweep]) begin
          state[sweep] <= SESS_STOP;
          sess_live[sweep] <= 1'b0;
        end else if ($signed(tick_count - deadline[sweep]) >= 0) begin
          state[sweep] <= SESS_STOP;
          sess_live[sweep] <= 1'b0;
          hb_reason[sweep] <= HB_DRAIN_LIMIT;
        end
      end

      // Handback finished
      if (hb_state == HB_DONE && (!hb_done_valid || hb_done_ready)) begin
        state[hb_sid] <= SESS_FREE;
        sess_active[hb_sid] <= 1'b0;
        sess_live[hb_sid] <= 1'b0;
        hb_cmd[hb_sid] <= 1'b0;
      end
    end
  end

  // Handback tags and drain deadlines hold data only and take no reset, so that reset
  // stays off their enables
  always_ff @(posedge clk) begin
    if (host_hb_valid) begin
      hb_tag[host_hb_sid] <= host_hb_tag;
      if (state[host_hb_sid] == SESS_ACTIVE) begin
        deadline[host_hb_sid] <= drain_end;
      end
    end
    for (int s = 0; s < CfgSessions; s++) begin
      if (timer_hb_valid && timer_hb_hot[s] && timer_hb_fin && state[s] == SESS_ACTIVE) begin
        deadline[s] <= drain_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    sel_started <= msg_open[hb_sid];
    sel_tls <= mode[hb_sid] != MODE_TCP;
    sel_sent <= msg_sent_bytes[hb_sid];
    sel_reason <= hb_reason[hb_sid];
    sel_com_nxt <= com_nxt[hb_sid];
    sel_una <= snd_una[hb_sid];
    sel_rcv_nxt <= rcv_nxt[hb_sid];
    sel_com_rec <= com_rec[hb_sid];
    sel_ts_recent <= ts_recent[hb_sid];
    sel_peer_wnd <= 16'(peer_wnd[hb_sid] >> peer_wscale[hb_sid]);
  end

  // Build the HANDBACK event from the committed state
  always_comb begin
    hb_b0 = '0;
    hb_b1 = '0;
    hb_b0.etype = EVT_HANDBACK;
    hb_b0.beats = 8'd2;
    hb_b0.sid = hb_sid;
    hb_b0.reason = sel_reason;
    hb_b0.snd_nxt = sel_com_nxt;
    hb_b0.snd_una = sel_una;
    hb_b0.rcv_nxt = sel_rcv_nxt;
    hb_b1.rec_seq = sel_com_rec + rec_t'(hb_rec_used);
    hb_b1.ts_recent = sel_ts_recent;
    hb_b1.partial_bytes = hb_partial;
    hb_b1.peer_wnd = sel_peer_wnd;
  end

  assign bcast_cmd = (cmd_state == CMD_WRITE);

  // Handback sequence, one session at a time
  always_ff @(posedge clk) begin
    if (rst) begin
      hb_state <= HB_IDLE;
      hb_sid <= '0;
      flush_req <= 1'b0;
      flush_seen <= 1'b0;
      hb_evt_valid <= 1'b0;
      hb_done_valid <= 1'b0;
    end else begin
      flush_req  <= 1'b0;
      flush_seen <= flush_req;
      if (hb_done_valid && hb_done_ready) begin
        hb_done_valid <= 1'b0;
      end
      case (hb_state)
        HB_IDLE: begin
          if (stop_any) begin
            hb_sid <= sid_t'(stop_first);
            flush_req <= 1'b1;
            hb_state <= HB_FLUSH;
          end
        end
        HB_FLUSH: begin
          // Take the open message as sampled before the flush dropped it. Its
          // record is given back when no byte of it was sent.
          if (flush_seen) begin
            hb_partial  <= sel_started ? sel_sent : '0;
            hb_rec_used <= sel_started && sel_tls && sel_sent != '0;
          end
          if (!flush_req && !flush_busy) begin
            hb_state <= HB_SETTLE;
          end
        end
        // Wait at least one more cycle, so that payload the receive path delivered
        // before it saw the stop has reached rcv_nxt. The ring is checked again here,
        // three cycles or more after the stop, because a resend read taken in the
        // cycle of the stop reaches ring_idle only then.
        HB_SETTLE: begin
          if (ring_idle[hb_sid]) begin
            hb_state <= HB_FORM;
          end
        end
        HB_FORM: begin
          hb_evt_valid <= 1'b1;
          hb_evt_beats <= {hb_b1, hb_b0};
          hb_state <= HB_EVENT;
        end
        HB_EVENT: begin
          if (hb_evt_ready) begin
            hb_evt_valid <= 1'b0;
            hb_state <= HB_BCAST;
          end
        end
        HB_BCAST: begin
          if (!bcast_cmd) begin
            hb_state <= HB_DONE;
          end
        end
        default: begin
          if (!hb_done_valid || hb_done_ready) begin
            hb_done_valid <= hb_cmd[hb_sid];
            hb_done.tag <= hb_tag[hb_sid];
            hb_done.opcode <= OP_SESS_HANDBACK;
            hb_done.status <= ST_OK;
            hb_done.detail <= '0;
            hb_state <= HB_IDLE;
          end
        end
      endcase
    end
  end

  assign flush_sid = hb_sid;

  // Stopped sessions for the receive path
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (rst) begin
        install.stop[s] <= 1'b0;
      end else begin
        install.stop[s] <= (state[s] == SESS_STOP);
      end
    end
  end

  // Broadcast installs and handbacks after the table is written
  always_ff @(posedge clk) begin
    if (rst) begin
      install.valid <= 1'b0;
    end else begin
      install.valid <= bcast_cmd || (hb_state == HB_BCAST);
    end
    if (bcast_cmd) begin
      install.sid <= w0.sid;
      install.gen <= gen[w0.sid] + 1'b1;
      install.active <= 1'b1;
      install.words <= words;
    end else begin
      install.sid <= hb_sid;
      install.gen <= gen[hb_sid];
      install.active <= 1'b0;
      install.words <= '0;
    end
  end
endmodule
