// Per-session receive state and segment processing

module mz_rx_ack
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    mz_install_if.dst  install,
    mz_txcommit_if.dst txcommit,
    mz_ackupd_if.src   ackupd,

    // Frame record and storage, the cycle after the last window
    input logic rec_valid,
    input rx_frame_t rec,
    input logic rec_stored,
    input logic [RxCountW-1:0] rec_entries,

    // Session lookup
    input logic cam_hit,
    input sid_t cam_sid,
    input logic [CfgSessions-1:0] cam_touched,

    // Checksums and timestamp option, two cycles after the record
    input logic ip_ok,
    input logic tcp_ok,
    input logic ts_found,
    input logic [31:0] ts_val,
    input logic [31:0] ts_ecr,

    // Event room outside the fire reserve, less what is promised
    input logic [RoomW-1:0] room_beats,
    input logic [PendW-1:0] pending_beats,

    // Reader descriptor, one for every stored frame
    output logic desc_valid,
    output rx_desc_t desc,
    output logic [PendW-1:0] commit_beats,

    // Counters
    output logic [StatCount-1:0] stat_inc,
    output logic rx_drop
);
  localparam int unsigned SessIdxW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;
  localparam int unsigned SessW = $bits(rx_sess_t);
  localparam int unsigned StatW = $clog2(StatCount);

  // Install words, of which this unit keeps a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_install_w0_t install_w0;
  cmd_install_w1_t install_w1;
  cmd_install_w2_t install_w2;
  cmd_install_w3_t install_w3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic install_write;
  rx_sess_t install_state;

  assign install_w0 = cmd_install_w0_t'(install.words[0]);
  assign install_w1 = cmd_install_w1_t'(install.words[1]);
  assign install_w2 = cmd_install_w2_t'(install.words[2]);
  assign install_w3 = cmd_install_w3_t'(install.words[3]);
  assign install_write = install.valid && install.active;
  assign install_state = '{
          snd_una: install_w2.snd_nxt,
          peer_wnd: install_w3.peer_wnd,
          peer_wscale: install_w0.peer_wscale,
          rcv_nxt: install_w3.rcv_nxt,
          ts_recent: install_w1.ts_recent,
          dup_count: '0,
          rcv_span: 32'(install_w3.rcv_wnd) << install_w0.own_wscale
      };

  // A segment whose session is reinstalled or handed back in flight is not its own
  function automatic logic install_hits(input logic valid, input sid_t a, input sid_t b);
    return valid && (a == b);
  endfunction

  // Stage 1: header checks and state reads
  logic s1_ip_hdr_ok;
  logic s1_tcp;
  logic s1_tcp_hdr_ok;
  logic [15:0] s1_pay_len;
  logic [7:0] s1_pay_off;
  logic [5:0] s1_ihl_bytes;
  logic [5:0] s1_doff_bytes;
  logic [4:0] s1_ip_start;
  logic s1_hit;

  assign s1_ihl_bytes = {rec.ihl, 2'b00};
  assign s1_doff_bytes = {rec.doff, 2'b00};
  assign s1_ip_start = rec.vlan ? 5'd18 : 5'd14;
  assign s1_ip_hdr_ok = (rec.ip_version == 4'd4) && (rec.ihl >= 4'd5)
      && (rec.total_len >= 16'(s1_ihl_bytes))
      && (17'(rec.bytes) >= 17'(rec.total_len) + 17'(s1_ip_start));
  assign s1_tcp = (rec.protocol == ProtoTcp) && !rec.fragment;
  assign s1_tcp_hdr_ok = (rec.tcp_len >= 16'd20) && (rec.doff >= 4'd5)
      && (16'(s1_doff_bytes) <= rec.tcp_len);
  assign s1_pay_len = rec.tcp_len - 16'(s1_doff_bytes);
  assign s1_pay_off = 8'(s1_ip_start) + 8'(s1_ihl_bytes) + 8'(s1_doff_bytes);
  assign s1_hit = cam_hit && !cam_touched[SessIdxW'(cam_sid)] && !install_hits(
      install.valid, install.sid, cam_sid
  );

  // Session state, written by installs and by segments
  logic state_we;
  logic [SessIdxW-1:0] state_waddr;
  rx_sess_t state_wdata;
  rx_sess_t state_rdata;
  logic seg_we;
  sid_t seg_sid;
  rx_sess_t seg_state;
  rx_sess_t seg_state_q;
  logic seg_delivered;
  seq_t seg_rcv_advanced;
  logic held_we;
  sid_t held_sid;
  rx_sess_t held_state;

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(SessW)
  ) u_state (
      .clk(clk),
      .we(state_we),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .re(rec_valid),
      .raddr(SessIdxW'(cam_sid)),
      .rdata(state_rdata)
  );

  // Installs take the port first and a segment write waits one cycle
  always_comb begin
    state_we = 1'b0;
    state_waddr = '0;
    state_wdata = install_state;
    if (install_write) begin
      state_we = 1'b1;
      state_waddr = SessIdxW'(install.sid);
    end else if (held_we) begin
      state_we = 1'b1;
      state_waddr = SessIdxW'(held_sid);
      state_wdata = held_state;
    end else if (seg_we) begin
      state_we = 1'b1;
      state_waddr = SessIdxW'(seg_sid);
      state_wdata = seg_state;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_we <= 1'b0;
    end else if (install_write) begin
      held_we <= (held_we || seg_we) &&
          !install_hits(1'b1, install.sid, held_we ? held_sid : seg_sid);
    end else if (held_we) begin
      held_we <= seg_we;
    end else begin
      held_we <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!held_we || !install_write) begin
      held_sid   <= seg_sid;
      held_state <= seg_state;
    end
  end

  // Committed snd_nxt, written by installs and by the session table
  logic nxt_we;
  logic [SessIdxW-1:0] nxt_waddr;
  seq_t nxt_wdata;
  seq_t nxt_rdata;
  logic commit_held;
  sid_t commit_sid;
  seq_t commit_nxt;

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(SeqW)
  ) u_snd_nxt (
      .clk(clk),
      .we(nxt_we),
      .waddr(nxt_waddr),
      .wdata(nxt_wdata),
      .re(rec_valid),
      .raddr(SessIdxW'(cam_sid)),
      .rdata(nxt_rdata)
  );

  always_comb begin
    nxt_we = 1'b0;
    nxt_waddr = '0;
    nxt_wdata = install_w2.snd_nxt;
    if (install_write) begin
      nxt_we = 1'b1;
      nxt_waddr = SessIdxW'(install.sid);
    end else if (commit_held) begin
      nxt_we = 1'b1;
      nxt_waddr = SessIdxW'(commit_sid);
      nxt_wdata = commit_nxt;
    end else if (txcommit.valid) begin
      nxt_we = 1'b1;
      nxt_waddr = SessIdxW'(txcommit.sid);
      nxt_wdata = txcommit.snd_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      commit_held <= 1'b0;
    end else if (install_write) begin
      commit_held <= (commit_held || txcommit.valid) &&
          !install_hits(1'b1, install.sid, commit_held ? commit_sid : txcommit.sid);
    end else if (commit_held) begin
      commit_held <= txcommit.valid;
    end else begin
      commit_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!commit_held || !install_write) begin
      commit_sid <= txcommit.sid;
      commit_nxt <= txcommit.snd_nxt;
    end
  end

  // Segment fields used after the header checks
  typedef struct packed {
    logic user;
    logic [FrameLenW-1:0] bytes;
    logic is_ipv4;
    logic [7:0] flags;
    seq_t seq;
    seq_t ack;
    logic [15:0] window;
  } seg_t;

  // Stage 2 registers
  logic s2_valid;
  seg_t s2;
  logic s2_stored;
  logic [RxCountW-1:0] s2_entries;
  logic s2_ip_hdr_ok;
  logic s2_tcp;
  logic s2_tcp_hdr_ok;
  logic [15:0] s2_pay_len;
  logic [7:0] s2_pay_off;
  logic s2_hit;
  sid_t s2_sid;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2 <= '{
        user: rec.user,
        bytes: rec.bytes,
        is_ipv4: rec.is_ipv4,
        flags: rec.flags,
        seq: rec.seq,
        ack: rec.ack,
        window: rec.window
    };
    s2_stored <= rec_stored;
    s2_entries <= rec_entries;
    s2_ip_hdr_ok <= s1_ip_hdr_ok;
    s2_tcp <= s1_tcp;
    s2_tcp_hdr_ok <= s1_tcp_hdr_ok;
    s2_pay_len <= s1_pay_len;
    s2_pay_off <= s1_pay_off;
    s2_hit <= s1_hit;
    s2_sid <= cam_sid;
  end

  // Stage 2: compare the segment with the session state
  rx_sess_t state;
  logic c2_in_order;
  logic c2_una_ahead;
  logic c2_una_covered;
  logic c2_ack_same;
  logic c2_outstanding;
  logic c2_wnd_same;
  logic c2_rst_in_window;
  logic [15:0] c2_peer_raw;
  logic [31:0] c2_peer_scaled;
  logic [OutBeatsW:0] c2_rx_beats;
  logic [OutBeatsW:0] c2_raw_beats;
  logic rcv_wrapped;
  logic [SeqW+1:0] span_diff;
  seq_t ack_offset;
  seq_t nxt_offset;

  assign state = state_rdata;
  assign ack_offset = s2.ack - state.snd_una;
  assign nxt_offset = nxt_rdata - s2.ack;
  assign c2_in_order = (s2.seq == state.rcv_nxt);
  assign c2_una_ahead = (ack_offset != '0) && !ack_offset[SeqW-1];
  assign c2_una_covered = !nxt_offset[SeqW-1];
  assign c2_ack_same = (ack_offset == '0);
  assign c2_outstanding = (nxt_rdata != state.snd_una);
  assign c2_wnd_same = (s2.window == state.peer_wnd);

  // Test seq - rcv_nxt < rcv_span as two subtractions side by side instead
  // of one after the other, because the state comes late from its RAM
  assign rcv_wrapped = (s2.seq < state.rcv_nxt);
  assign span_diff = {2'b00, s2.seq} + {2'b11, ~state.rcv_nxt} + {2'b11, ~state.rcv_span}
      + (SeqW + 2)'(2);
  assign c2_rst_in_window = c2_in_order
      || (rcv_wrapped ? (span_diff[SeqW+1:SeqW] == 2'b10) : span_diff[SeqW+1]);

  assign c2_peer_raw = s2.flags[TcpAck] ? s2.window : state.peer_wnd;
  assign c2_peer_scaled = 32'(c2_peer_raw) << state.peer_wscale;
  assign c2_rx_beats = (OutBeatsW + 1)'(1) + (OutBeatsW + 1)'((17'(s2_pay_len) + 17'd15) >> 4);
  assign c2_raw_beats = (OutBeatsW + 1)'(1) + (OutBeatsW + 1)'((17'(s2.bytes) + 17'd15) >> 4);

  // Stage 3 registers
  logic s3_valid;
  logic s3_user;
  logic [FrameLenW-1:0] s3_bytes;
  logic s3_is_ipv4;
  logic [7:0] s3_flags;
  seq_t s3_seq;
  seq_t s3_ack;
  logic s3_stored;
  logic [RxCountW-1:0] s3_entries;
  logic s3_ip_hdr_ok;
  logic s3_tcp;
  logic s3_tcp_hdr_ok;
  logic [15:0] s3_pay_len;
  logic [7:0] s3_pay_off;
  logic s3_hit;
  sid_t s3_sid;
  rx_sess_t s3_state;
  logic s3_in_order;
  logic s3_una_ahead;
  logic s3_una_covered;
  logic s3_ack_same;
  logic s3_outstanding;
  logic s3_wnd_same;
  logic s3_rst_in_window;
  logic [15:0] s3_peer_raw;
  logic [31:0] s3_peer_scaled;
  logic [OutBeatsW:0] s3_rx_beats;
  logic [OutBeatsW:0] s3_raw_beats;
  logic s3_stopped;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_user <= s2.user;
    s3_bytes <= s2.bytes;
    s3_is_ipv4 <= s2.is_ipv4;
    s3_flags <= s2.flags;
    s3_seq <= s2.seq;
    s3_ack <= s2.ack;
    s3_stored <= s2_stored;
    s3_entries <= s2_entries;
    s3_ip_hdr_ok <= s2_ip_hdr_ok;
    s3_tcp <= s2_tcp;
    s3_tcp_hdr_ok <= s2_tcp_hdr_ok;
    s3_pay_len <= s2_pay_len;
    s3_pay_off <= s2_pay_off;
    s3_hit <= s2_hit && !install_hits(install.valid, install.sid, s2_sid);
    s3_sid <= s2_sid;
    s3_state <= state;
    s3_in_order <= c2_in_order;
    s3_una_ahead <= c2_una_ahead;
    s3_una_covered <= c2_una_covered;
    s3_ack_same <= c2_ack_same;
    s3_outstanding <= c2_outstanding;
    s3_wnd_same <= c2_wnd_same;
    s3_rst_in_window <= c2_rst_in_window;
    s3_peer_raw <= c2_peer_raw;
    s3_peer_scaled <= c2_peer_scaled;
    s3_rx_beats <= c2_rx_beats;
    s3_raw_beats <= c2_raw_beats;
    s3_stopped <= install.stop[SessIdxW'(s2_sid)];
  end

  // Stage 3: classify and decide
  logic bad;
  logic tcp_frame;
  logic seg;
  logic raw;
  logic rst_flag;
  logic accept;
  logic live;
  logic ack_flag;
  logic una_move;
  logic dup;
  logic has_payload;
  logic room_rx;
  logic room_raw;
  logic rx_candidate;
  logic deliver_rx;
  logic deliver_raw;
  logic no_room;
  logic out_of_order;
  logic fin;
  logic [PendW+1:0] rx_room_left;
  logic [PendW+1:0] raw_room_left;
  logic [PendW-1:0] s4_commit;
  rx_sess_t next_state;

  assign bad = s3_user || (s3_bytes == '0) || (s3_is_ipv4 && (!s3_ip_hdr_ok || !ip_ok))
      || (s3_is_ipv4 && s3_ip_hdr_ok && s3_tcp && (!s3_tcp_hdr_ok || !tcp_ok));
  assign tcp_frame = s3_is_ipv4 && s3_ip_hdr_ok && s3_tcp && s3_tcp_hdr_ok;
  assign seg = !bad && tcp_frame && s3_hit && !install_hits(install.valid, install.sid, s3_sid);
  assign raw = !bad && !seg;

  assign rst_flag = s3_flags[TcpRst];
  assign ack_flag = s3_flags[TcpAck];
  assign accept = seg && (!rst_flag || s3_rst_in_window);
  assign una_move = ack_flag && s3_una_ahead && s3_una_covered;
  assign dup = ack_flag && s3_ack_same && (s3_pay_len == '0) && s3_wnd_same && s3_outstanding;
  assign has_payload = (s3_pay_len != '0);

  // Payload of a stopped session is neither delivered nor answered, so that
  // rcv_nxt stays as HANDBACK reports it and the host receives it again
  assign live = accept && !rst_flag && !s3_stopped;

  // Room left for events, counting the one decided in the last cycle. Each
  // test is one signed sum, so that a single carry chain decides it.
  assign rx_room_left = (PendW + 2)'(room_beats) - (PendW + 2)'(pending_beats)
      - (PendW + 2)'(s4_commit) - (PendW + 2)'(s3_rx_beats);
  assign raw_room_left = (PendW + 2)'(room_beats) - (PendW + 2)'(pending_beats)
      - (PendW + 2)'(s4_commit) - (PendW + 2)'(s3_raw_beats);
  assign room_rx = !rx_room_left[PendW+1];
  assign room_raw = !raw_room_left[PendW+1];

  // Describe the event by the candidate, which does not wait for the room
  // test. The reader never uses a description that it does not deliver.
  assign rx_candidate = live && has_payload && s3_in_order && s3_stored;
  assign deliver_rx = rx_candidate && room_rx;
  assign deliver_raw = raw && room_raw && s3_stored;
  assign no_room = (live && has_payload && s3_in_order && !deliver_rx) || (raw && !deliver_raw);
  assign out_of_order = live && has_payload && !s3_in_order;
  assign fin = live && s3_flags[TcpFin] && s3_in_order && (!has_payload || deliver_rx);

  always_comb begin
    next_state = s3_state;
    if (una_move) begin
      next_state.snd_una   = s3_ack;
      next_state.dup_count = '0;
    end else if (dup && s3_state.dup_count != '1) begin
      next_state.dup_count = s3_state.dup_count + 1'b1;
    end
    next_state.peer_wnd = s3_peer_raw;
    if (ts_found && s3_in_order) begin
      next_state.ts_recent = ts_val;
    end
  end

  // Stage 4: broadcast, write back and describe the frame to the reader
  always_ff @(posedge clk) begin
    if (rst) begin
      ackupd.valid <= 1'b0;
      seg_we <= 1'b0;
      desc_valid <= 1'b0;
      s4_commit <= '0;
      stat_inc <= '0;
      rx_drop <= 1'b0;
    end else begin
      ackupd.valid <= s3_valid && accept;
      seg_we <= s3_valid && accept && !rst_flag;
      desc_valid <= s3_valid && s3_stored;
      s4_commit <= (s3_valid && (deliver_rx || deliver_raw))
          ? PendW'(deliver_raw ? s3_raw_beats : s3_rx_beats) : '0;
      stat_inc <= '0;
      stat_inc[StatW'(STAT_RX_FRAMES)] <= s3_valid;
      stat_inc[StatW'(STAT_RX_BAD_CSUM)] <= s3_valid && bad;
      stat_inc[StatW'(STAT_RX_NO_ROOM)] <= s3_valid && no_room;
      stat_inc[StatW'(STAT_RX_OOO)] <= s3_valid && out_of_order;
      stat_inc[StatW'(STAT_RX_RAW)] <= s3_valid && deliver_raw;
      rx_drop <= s3_valid && no_room;
    end
  end

  assign commit_beats = s4_commit;

  always_ff @(posedge clk) begin
    seg_sid <= s3_sid;
    seg_state_q <= next_state;
    seg_delivered <= deliver_rx;
    // Add the payload behind the state register, off the state RAM's read path
    seg_rcv_advanced <= s3_state.rcv_nxt + 32'(s3_pay_len);

    ackupd.sid <= s3_sid;
    ackupd.una_valid <= !rst_flag && una_move;
    ackupd.snd_una <= rst_flag ? s3_state.snd_una : next_state.snd_una;
    ackupd.peer_wnd <= rst_flag ? 32'(s3_state.peer_wnd) << s3_state.peer_wscale : s3_peer_scaled;
    ackupd.ts_recent <= rst_flag ? s3_state.ts_recent : next_state.ts_recent;
    ackupd.dup_ack <= !rst_flag && dup;
    ackupd.dup_count <= rst_flag ? s3_state.dup_count : next_state.dup_count;
    ackupd.ts_present <= ts_found;
    ackupd.ts_ecr <= ts_ecr;
    ackupd.data_in_order <= deliver_rx;
    ackupd.out_of_order <= out_of_order;
    ackupd.rst <= rst_flag;
    ackupd.fin <= fin;

    desc.deliver <= deliver_rx || deliver_raw;
    desc.entries <= s3_entries;
    desc.event_info <= '{
        raw: !rx_candidate,
        first_entry: rx_candidate ? s3_pay_off[7:4] : '0,
        shift: rx_candidate ? s3_pay_off[3:0] : '0,
        len: rx_candidate ? s3_pay_len : s3_bytes,
        sid: rx_candidate ? s3_sid : '0,
        flags: rx_candidate ? s3_flags : '0,
        seq: rx_candidate ? s3_seq : '0
    };
  end

  // Advance rcv_nxt after the register, to keep the 64 bits of its choice
  // off the room test. A delivered segment never carries RST.
  always_comb begin
    seg_state = seg_state_q;
    if (seg_delivered) begin
      seg_state.rcv_nxt = seg_rcv_advanced;
    end
  end

  assign ackupd.rcv_nxt = seg_state.rcv_nxt;

  // The timer unit measures round trips itself
  assign ackupd.rtt_valid = 1'b0;
  assign ackupd.rtt_sample = '0;
endmodule
