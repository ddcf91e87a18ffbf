// Receive path unit testbench

module tb_rx;
  import mz_pkg::*;

  typedef byte unsigned bytes_t[$];

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;
  localparam longint unsigned WatchdogCycles = 400000;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // Design under test
  mz_axis_if #(
      .DataW(64),
      .UserW(1)
  ) mac_rx ();
  mz_install_if install ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_rxevt_if rxevt ();
  mz_stat_if stat ();
  mz_cfg_if cfg ();
  ptp_t ptp_time;
  logic init_done;

  mz_rx u_dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_time),
      .mac_rx(mac_rx),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .rxevt(rxevt)
  );

  initial begin
    cfg.ready = 1'b1;
    cfg.enable = 1'b1;
    cfg.kill_all = 1'b0;
    cfg.kill_sess = '0;
    cfg.tod_offset = '0;
    cfg.timer_tick = 16'd575;
    cfg.rto_init = 32'd1000000;
    cfg.rto_min = 32'd200000;
    cfg.rto_max = 32'd60000000;
    cfg.retry_limit = 8'd8;
    cfg.delack = 16'd40000;
    cfg.keepalive_idle = '0;
    cfg.keepalive_intvl = 32'd1000000;
    cfg.keepalive_probes = 8'd5;
    cfg.persist = 32'd200000;
    cfg.fire_wait_limit = 16'd2000;
    cfg.handback_drain_limit = 32'd100000;
    cfg.ts_shift = 32'd20;
    ptp_time = '0;
  end

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR: [%0d] %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  typedef enum int {
    FK_TCP,
    FK_UDP,
    FK_ARP
  } frame_kind_e;

  // Timestamp option placements
  typedef enum int {
    TS_NONE,
    TS_ALIGNED,
    TS_AFTER_MSS,
    TS_SPLIT,
    TS_NOP_RUN,
    TS_AFTER_EOL,
    TS_AFTER_SACK,
    TS_LAST
  } ts_place_e;

  class frame_c;
    frame_kind_e kind = FK_TCP;
    bit vlan;
    bit [15:0] vlan_tci;
    int ip_opt_words;
    bit fragment;
    bit [31:0] src_ip;
    bit [31:0] dst_ip;
    bit [15:0] src_port;
    bit [15:0] dst_port;
    bit [31:0] seq;
    bit [31:0] ack;
    bit [7:0] flags;
    bit [15:0] window;
    ts_place_e ts_place;
    bit [31:0] ts_val;
    bit [31:0] ts_ecr;
    bytes_t payload;
    int pad;
    bit bad_ip;
    bit bad_tcp;
    int truncate;
    bit error;
    bytes_t data;
    // What a parser must find
    bit ts_visible;
  endclass

  function automatic void put16(ref bytes_t q, input bit [15:0] v);
    q.push_back(v[15:8]);
    q.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t q, input bit [31:0] v);
    put16(q, v[31:16]);
    put16(q, v[15:0]);
  endfunction

  // Ones' complement sum, independent of the design
  function automatic bit [15:0] ones_sum(input bytes_t q, input int start, input int len,
                                         input int unsigned seed);
    int unsigned sum = seed;
    for (int i = 0; i < len; i += 2) begin
      int unsigned word = {q[start+i], (i + 1 < len) ? q[start+i+1] : 8'h00};
      sum += word;
    end
    while (sum >> 16 != 0) sum = (sum & 32'hffff) + (sum >> 16);
    return 16'(sum);
  endfunction

  // Build the TCP options for a timestamp placement
  function automatic bytes_t tcp_options(frame_c f);
    bytes_t o;
    f.ts_visible = 1'b1;
    case (f.ts_place)
      TS_NONE: begin
        f.ts_visible = 1'b0;
      end
      TS_ALIGNED: begin
        o = {8'h01, 8'h01};
      end
      TS_AFTER_MSS: begin
        o = {8'h02, 8'h04, 8'h05, 8'hb4, 8'h04, 8'h02, 8'h01};
      end
      TS_SPLIT: begin
        // Kind byte at TCP offset 31, the last lane of a window
        o = {8'h02, 8'h04, 8'h05, 8'hb4, 8'h01, 8'h01, 8'h03, 8'h03, 8'h07, 8'h01, 8'h01};
      end
      TS_NOP_RUN: begin
        for (int i = 0; i < 17; i++) o.push_back(8'h01);
      end
      TS_AFTER_EOL: begin
        o = {8'h01, 8'h00, 8'h01, 8'h01};
        f.ts_visible = 1'b0;
      end
      TS_AFTER_SACK: begin
        // A SACK block whose edges hold bytes that look like a timestamp option
        o = {8'h01, 8'h01, 8'h05, 8'h0a, 8'h08, 8'h0a, 8'h11, 8'h22, 8'h08, 8'h0a, 8'h33, 8'h44};
      end
      default: begin
        o = {
          8'h04,
          8'h02,
          8'h01,
          8'h01,
          8'h03,
          8'h03,
          8'h07,
          8'h02,
          8'h04,
          8'h05,
          8'hb4,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01,
          8'h01
        };
      end
    endcase
    if (f.ts_place != TS_NONE) begin
      o.push_back(8'h08);
      o.push_back(8'h0a);
      put32(o, f.ts_val);
      put32(o, f.ts_ecr);
    end
    while (o.size() % 4 != 0) o.push_back(8'h00);
    return o;
  endfunction

  function automatic void build(frame_c f);
    bytes_t q;
    bytes_t opts;
    int ip_start;
    int tcp_start;
    int l4_len;
    int ihl;
    bit [15:0] sum;

    // Ethernet
    put32(q, 32'h0200_0000);
    put16(q, 16'h0001);
    put32(q, 32'h0200_0000);
    put16(q, 16'h0002);
    if (f.vlan) begin
      put16(q, 16'h8100);
      put16(q, f.vlan_tci);
    end
    if (f.kind == FK_ARP) begin
      put16(q, 16'h0806);
      for (int i = 0; i < 28; i++) q.push_back(8'(i * 7 + 3));
      f.data = q;
      return;
    end
    put16(q, 16'h0800);

    // IPv4 header
    ip_start = q.size();
    ihl = 5 + f.ip_opt_words;
    if (f.kind == FK_TCP) begin
      opts   = tcp_options(f);
      l4_len = 20 + opts.size() + f.payload.size();
    end else begin
      l4_len = 8 + f.payload.size();
    end
    q.push_back(8'(8'h40 | ihl));
    q.push_back(8'h00);
    put16(q, 16'(4 * ihl + l4_len));
    put16(q, 16'h1234);
    put16(q, f.fragment ? 16'h2000 : 16'h4000);
    q.push_back(8'd64);
    q.push_back((f.kind == FK_TCP) ? 8'd6 : 8'd17);
    put16(q, 16'h0000);
    put32(q, f.src_ip);
    put32(q, f.dst_ip);
    for (int i = 0; i < f.ip_opt_words; i++)
    put32(q, (i == f.ip_opt_words - 1) ? 32'h0101_0100 : 32'h0101_0101);
    sum = ~ones_sum(q, ip_start, 4 * ihl, 0);
    if (f.bad_ip) sum ^= 16'h0100;
    q[ip_start+10] = sum[15:8];
    q[ip_start+11] = sum[7:0];

    // TCP or UDP
    tcp_start = q.size();
    if (f.kind == FK_TCP) begin
      int unsigned pseudo;
      put16(q, f.src_port);
      put16(q, f.dst_port);
      put32(q, f.seq);
      put32(q, f.ack);
      q.push_back(8'((5 + opts.size() / 4) << 4));
      q.push_back(f.flags);
      put16(q, f.window);
      put16(q, 16'h0000);
      put16(q, 16'h0000);
      foreach (opts[i]) q.push_back(opts[i]);
      foreach (f.payload[i]) q.push_back(f.payload[i]);
      pseudo = f.src_ip[31:16] + f.src_ip[15:0] + f.dst_ip[31:16] + f.dst_ip[15:0] + 6 + l4_len;
      sum = ~ones_sum(q, tcp_start, l4_len, pseudo);
      if (f.bad_tcp) sum ^= 16'h0008;
      q[tcp_start+16] = sum[15:8];
      q[tcp_start+17] = sum[7:0];
    end else begin
      put16(q, f.src_port);
      put16(q, f.dst_port);
      put16(q, 16'(l4_len));
      put16(q, 16'h0000);
      foreach (f.payload[i]) q.push_back(f.payload[i]);
    end
    for (int i = 0; i < f.pad; i++) q.push_back(8'h00);
    for (int i = 0; i < f.truncate && q.size() > 1; i++) void'(q.pop_back());
    f.data = q;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the sessions, from the specification
  // ---------------------------------------------------------------------------

  localparam int Sessions = CfgSessions;

  typedef struct {
    bit installed;
    bit [31:0] local_ip;
    bit [31:0] peer_ip;
    bit [15:0] local_port;
    bit [15:0] peer_port;
    bit [31:0] snd_una;
    bit [31:0] snd_nxt;
    bit [31:0] rcv_nxt;
    bit [31:0] ts_recent;
    bit [15:0] peer_wnd;
    bit [15:0] rcv_wnd;
    bit [3:0] peer_wscale;
    bit [3:0] own_wscale;
    int dup_count;
  } sess_m_t;

  sess_m_t sess[Sessions];
  // Sessions the session table has stopped, waiting for their HANDBACK
  bit stopped_m[Sessions];

  typedef struct {
    int sid;
    bit una_valid;
    bit [31:0] snd_una;
    bit [31:0] peer_wnd;
    bit [31:0] rcv_nxt;
    bit [31:0] ts_recent;
    bit dup_ack;
    int dup_count;
    bit ts_present;
    bit [31:0] ts_ecr;
    bit in_order;
    bit out_of_order;
    bit rst;
    bit fin;
    int frame_id;
  } ack_exp_t;

  class event_c;
    bit [127:0] head;
    bytes_t bytes;
  endclass

  ack_exp_t ack_q[$];
  event_c event_q[$];

  // Counters the model expects
  int exp_frames = 0;
  int exp_bad = 0;
  int exp_no_room = 0;
  int exp_ooo = 0;
  int exp_raw = 0;

  // Room regime of the event FIFO
  int room_mode = 0;  // 0 ample, 1 none, 2 limited
  int room_limit = 0;

  function automatic bit room_for(int beats);
    if (room_mode == 0) return 1'b1;
    if (room_mode == 1) return 1'b0;
    return beats <= room_limit;
  endfunction

  // Receive FIFO fill, tracked only while the event port is held off
  localparam int RxFifoEntries = 1024;
  bit fifo_track = 1'b0;
  int fifo_used = 0;

  function automatic bit stored(frame_c f);
    int entries = ((f.data.size() + 7) / 8 + 1) / 2;
    if (!fifo_track) return 1'b1;
    if (fifo_used + entries > RxFifoEntries) return 1'b0;
    fifo_used += entries;
    return 1'b1;
  endfunction

  function automatic int event_beats(int len);
    return 1 + (len + 15) / 16;
  endfunction

  function automatic bit [127:0] rx_head(bit raw, int sid, bit [7:0] flags, int len,
                                         bit [31:0] seq);
    bit [127:0] h = '0;
    int beats = event_beats(len);
    h[7:0]  = raw ? 8'h05 : 8'h04;
    h[15:8] = (beats > 255) ? 8'hff : 8'(beats);
    if (!raw) begin
      h[21:16] = 6'(sid);
      h[31:24] = flags;
      h[79:48] = seq;
    end
    h[47:32] = 16'(len);
    return h;
  endfunction

  function automatic void expect_raw(frame_c f);
    if (room_for(event_beats(f.data.size())) && stored(f)) begin
      event_c e = new();
      e.head  = rx_head(1'b1, 0, 8'h00, f.data.size(), 32'h0);
      e.bytes = f.data;
      event_q.push_back(e);
      exp_raw++;
    end else begin
      exp_no_room++;
    end
  endfunction

  function automatic bit seq_after(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) > 0;
  endfunction

  int frames_modeled = 0;

  function automatic void model(frame_c f);
    int sid = -1;
    sess_m_t s;
    ack_exp_t a;
    bit ack_flag;
    bit in_order;
    bit has_payload;
    bit deliver;
    exp_frames++;
    frames_modeled++;

    // Drops and non-session frames
    if (f.error || (f.kind != FK_ARP && (f.bad_ip || f.truncate > 0))) begin
      exp_bad++;
      return;
    end
    if (f.kind == FK_TCP && !f.fragment && f.bad_tcp) begin
      exp_bad++;
      return;
    end
    if (f.kind == FK_TCP && !f.fragment) begin
      for (int i = 0; i < Sessions; i++) begin
        if (sess[i].installed && sess[i].local_ip == f.dst_ip && sess[i].peer_ip == f.src_ip &&
            sess[i].local_port == f.dst_port && sess[i].peer_port == f.src_port)
          sid = i;
      end
    end
    if (sid < 0) begin
      expect_raw(f);
      return;
    end

    // Session segment
    s = sess[sid];
    in_order = (f.seq == s.rcv_nxt);
    has_payload = (f.payload.size() > 0);
    ack_flag = f.flags[TcpAck];
    a = '{
        sid: sid,
        una_valid: 0,
        snd_una: s.snd_una,
        peer_wnd: 32'(s.peer_wnd) << s.peer_wscale,
        rcv_nxt: s.rcv_nxt,
        ts_recent: s.ts_recent,
        dup_ack: 0,
        dup_count: s.dup_count,
        ts_present: f.ts_visible,
        ts_ecr: f.ts_ecr,
        in_order: 0,
        out_of_order: 0,
        rst: 0,
        fin: 0,
        frame_id: frames_modeled - 1
    };
    if (f.flags[TcpRst]) begin
      bit [31:0] offset = f.seq - s.rcv_nxt;
      if (in_order || offset < (32'(s.rcv_wnd) << s.own_wscale)) begin
        a.rst = 1'b1;
        ack_q.push_back(a);
      end
      return;
    end
    if (ack_flag) begin
      if (seq_after(f.ack, s.snd_una) && !seq_after(f.ack, s.snd_nxt)) begin
        s.snd_una   = f.ack;
        s.dup_count = 0;
        a.una_valid = 1'b1;
      end else if (f.ack == s.snd_una && !has_payload && f.window == s.peer_wnd &&
                   s.snd_nxt != s.snd_una) begin
        a.dup_ack = 1'b1;
        if (s.dup_count < 3) s.dup_count++;
      end
      s.peer_wnd = f.window;
    end
    if (in_order && f.ts_visible) s.ts_recent = f.ts_val;
    deliver = 1'b0;
    if (has_payload) begin
      if (stopped_m[sid]) begin
        // Payload of a stopped session is dropped without a count or an answer
      end else if (!in_order) begin
        a.out_of_order = 1'b1;
        exp_ooo++;
      end else if (room_for(event_beats(f.payload.size())) && stored(f)) begin
        event_c e = new();
        e.head  = rx_head(1'b0, sid, f.flags, f.payload.size(), f.seq);
        e.bytes = f.payload;
        event_q.push_back(e);
        deliver   = 1'b1;
        s.rcv_nxt = s.rcv_nxt + f.payload.size();
      end else begin
        exp_no_room++;
      end
    end
    a.in_order = deliver;
    a.fin = !stopped_m[sid] && f.flags[TcpFin] && in_order && (!has_payload || deliver);
    a.snd_una = s.snd_una;
    a.peer_wnd = 32'(s.peer_wnd) << s.peer_wscale;
    a.rcv_nxt = s.rcv_nxt;
    a.ts_recent = s.ts_recent;
    a.dup_count = s.dup_count;
    ack_q.push_back(a);
    sess[sid] = s;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  frame_c tx_q[$];
  int gap_max = 3;
  int frames_sent = 0;

  initial begin
    mac_rx.tvalid = 1'b0;
    mac_rx.tlast  = 1'b0;
    mac_rx.tuser  = '0;
    mac_rx.tkeep  = '0;
    mac_rx.tdata  = '0;
  end

  // Put frames on the MAC stream at line rate, with random gaps
  initial begin
    @(posedge clk);
    forever begin
      if (tx_q.size() == 0) begin
        @(posedge clk);
        mac_rx.tvalid <= 1'b0;
        mac_rx.tlast  <= 1'b0;
        mac_rx.tuser  <= '0;
      end else begin
        frame_c f;
        int beats;
        int gap;
        f = tx_q.pop_front();
        beats = (f.data.size() + 7) / 8;
        for (int b = 0; b < beats; b++) begin
          logic [63:0] d;
          logic [ 7:0] k;
          d = '0;
          k = '0;
          for (int lane = 0; lane < 8; lane++) begin
            if (b * 8 + lane < f.data.size()) begin
              d[lane*8+:8] = f.data[b*8+lane];
              k[lane] = 1'b1;
            end
          end
          @(posedge clk);
          mac_rx.tvalid <= 1'b1;
          mac_rx.tdata  <= d;
          mac_rx.tkeep  <= k;
          mac_rx.tlast  <= (b == beats - 1);
          mac_rx.tuser  <= (b == beats - 1) && f.error;
        end
        frames_sent++;
        gap = $urandom_range(gap_max, 0);
        for (int g = 0; g < gap; g++) begin
          @(posedge clk);
          mac_rx.tvalid <= 1'b0;
          mac_rx.tlast  <= 1'b0;
          mac_rx.tuser  <= '0;
        end
      end
    end
  end

  // Send one frame: model it, then queue it
  task automatic send(frame_c f);
    build(f);
    model(f);
    tx_q.push_back(f);
  endtask

  task automatic wait_idle(int cycles = 60);
    while (tx_q.size() != 0) @(posedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  // Install and handback broadcasts
  task automatic do_install(int sid, bit [31:0] local_ip, bit [31:0] peer_ip, bit [15:0] local_port,
                            bit [15:0] peer_port, bit [31:0] snd_nxt, bit [31:0] rcv_nxt,
                            bit [15:0] peer_wnd, bit [3:0] peer_wscale, bit [15:0] rcv_wnd,
                            bit [3:0] own_wscale, bit [31:0] ts_recent);
    cmd_install_w0_t w0 = '0;
    cmd_install_w1_t w1 = '0;
    cmd_install_w2_t w2 = '0;
    cmd_install_w3_t w3 = '0;
    w0.opcode = OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.sid = sid_t'(sid);
    w0.mss = 16'd1460;
    w0.peer_wscale = peer_wscale;
    w0.own_wscale = own_wscale;
    w1.ts_recent = ts_recent;
    w2.src_ip = local_ip;
    w2.dst_ip = peer_ip;
    w2.src_port = local_port;
    w2.dst_port = peer_port;
    w2.snd_nxt = snd_nxt;
    w3.rcv_nxt = rcv_nxt;
    w3.peer_wnd = peer_wnd;
    w3.rcv_wnd = rcv_wnd;
    @(posedge clk);
    install.valid <= 1'b1;
    install.sid <= sid_t'(sid);
    install.gen <= '0;
    install.active <= 1'b1;
    install.words <= '0;
    install.words[0] <= w0;
    install.words[1] <= w1;
    install.words[2] <= w2;
    install.words[3] <= w3;
    @(posedge clk);
    install.valid <= 1'b0;
    sess[sid] = '{
        installed: 1,
        local_ip: local_ip,
        peer_ip: peer_ip,
        local_port: local_port,
        peer_port: peer_port,
        snd_una: snd_nxt,
        snd_nxt: snd_nxt,
        rcv_nxt: rcv_nxt,
        ts_recent: ts_recent,
        peer_wnd: peer_wnd,
        rcv_wnd: rcv_wnd,
        peer_wscale: peer_wscale,
        own_wscale: own_wscale,
        dup_count: 0
    };
  endtask

  task automatic do_handback(int sid);
    @(posedge clk);
    install.valid <= 1'b1;
    install.sid <= sid_t'(sid);
    install.active <= 1'b0;
    @(posedge clk);
    install.valid <= 1'b0;
    sess[sid].installed = 1'b0;
  endtask

  task automatic do_commit(int sid, bit [31:0] snd_nxt);
    @(posedge clk);
    txcommit.valid <= 1'b1;
    txcommit.sid <= sid_t'(sid);
    txcommit.kind <= JOB_HOST_SEG;
    txcommit.snd_nxt <= snd_nxt;
    @(posedge clk);
    txcommit.valid <= 1'b0;
    sess[sid].snd_nxt = snd_nxt;
  endtask

  initial begin
    install.valid = 1'b0;
    install.sid = '0;
    install.gen = '0;
    install.active = 1'b0;
    install.words = '0;
    install.stop = '0;
    txcommit.valid = 1'b0;
    txcommit.sid = '0;
    txcommit.kind = JOB_FIRE;
    txcommit.seq = '0;
    txcommit.pay_len = '0;
    txcommit.pay_sum = '0;
    txcommit.tcp_flags = '0;
    txcommit.snd_nxt = '0;
    txcommit.tsval = '0;
  end

  // ---------------------------------------------------------------------------
  // Event host side and monitors
  // ---------------------------------------------------------------------------

  int ready_pct = 100;

  always @(posedge clk) begin
    rxevt.tready <= ($urandom_range(99, 0) < ready_pct);
    case (room_mode)
      0: rxevt.room_beats <= 12'd4095;
      1: rxevt.room_beats <= 12'd0;
      default: rxevt.room_beats <= 12'(room_limit);
    endcase
  end

  // Assemble events and compare them with the model
  bit [127:0] cur_head;
  bytes_t cur_bytes;
  bit in_event = 1'b0;
  int events_seen = 0;

  task automatic check_event();
    event_c e;
    events_seen++;
    if (event_q.size() == 0) begin
      fail($sformatf("unexpected event, head %032h", cur_head));
      return;
    end
    e = event_q.pop_front();
    if (e.head !== cur_head) fail($sformatf("event head %032h, expected %032h", cur_head, e.head));
    if (e.bytes.size() != cur_bytes.size())
      fail($sformatf("event of %0d bytes, expected %0d", cur_bytes.size(), e.bytes.size()));
    else
      foreach (e.bytes[i])
        if (e.bytes[i] != cur_bytes[i]) begin
          fail($sformatf("event byte %0d is %02h, expected %02h", i, cur_bytes[i], e.bytes[i]));
          break;
        end
  endtask

  always @(posedge clk) begin
    if (!rst && rxevt.tvalid && rxevt.tready) begin
      if (!in_event) begin
        cur_head = rxevt.tdata;
        cur_bytes.delete();
        in_event = 1'b1;
        if (rxevt.tkeep !== '1) fail("head beat without full tkeep");
        if (rxevt.tlast) fail("head beat with tlast");
      end else begin
        for (int lane = 0; lane < 16; lane++) begin
          if (rxevt.tkeep[lane]) cur_bytes.push_back(rxevt.tdata[lane*8+:8]);
        end
        if (!rxevt.tlast && rxevt.tkeep !== '1) fail("partial tkeep before the last beat");
        if (rxevt.tlast) begin
          in_event = 1'b0;
          check_event();
        end
      end
    end
  end

  // Record the last beat of every frame, for the ACK latency
  longint unsigned last_beat_cycle[$];
  int max_ack_latency = 0;

  always @(posedge clk) begin
    if (!rst && mac_rx.tvalid && mac_rx.tlast) last_beat_cycle.push_back(cycle);
  end

  // Compare every segment broadcast with the model
  int acks_seen = 0;

  always @(posedge clk) begin
    if (!rst && ackupd.valid) begin
      ack_exp_t a;
      acks_seen++;
      if (ack_q.size() == 0) begin
        fail($sformatf("unexpected ackupd for session %0d", ackupd.sid));
      end else begin
        a = ack_q.pop_front();
        if (a.frame_id < last_beat_cycle.size() &&
            int'(cycle - last_beat_cycle[a.frame_id]) > max_ack_latency)
          max_ack_latency = int'(cycle - last_beat_cycle[a.frame_id]);
        if (ackupd.sid != sid_t'(a.sid) || ackupd.una_valid != a.una_valid ||
            ackupd.snd_una != a.snd_una || ackupd.peer_wnd != a.peer_wnd ||
            ackupd.rcv_nxt != a.rcv_nxt || ackupd.ts_recent != a.ts_recent ||
            ackupd.dup_ack != a.dup_ack || ackupd.dup_count != 2'(a.dup_count) ||
            ackupd.ts_present != a.ts_present || (a.ts_present && ackupd.ts_ecr != a.ts_ecr) ||
            ackupd.data_in_order != a.in_order || ackupd.out_of_order != a.out_of_order ||
            ackupd.rst != a.rst || ackupd.fin != a.fin || ackupd.rtt_valid != 1'b0)
          fail($sformatf(
               {
                 "ackupd sid %0d una %0b/%08h wnd %08h rcv %08h ts %08h dup %0b/%0d ",
                 "tsp %0b in %0b ooo %0b rst %0b fin %0b; expected sid %0d una %0b/%08h ",
                 "wnd %08h rcv %08h ts %08h dup %0b/%0d tsp %0b in %0b ooo %0b rst %0b fin %0b"
               },
               ackupd.sid,
               ackupd.una_valid,
               ackupd.snd_una,
               ackupd.peer_wnd,
               ackupd.rcv_nxt,
               ackupd.ts_recent,
               ackupd.dup_ack,
               ackupd.dup_count,
               ackupd.ts_present,
               ackupd.data_in_order,
               ackupd.out_of_order,
               ackupd.rst,
               ackupd.fin,
               a.sid,
               a.una_valid,
               a.snd_una,
               a.peer_wnd,
               a.rcv_nxt,
               a.ts_recent,
               a.dup_ack,
               a.dup_count,
               a.ts_present,
               a.in_order,
               a.out_of_order,
               a.rst,
               a.fin
               ));
      end
    end
  end

  // Count statistics pulses
  int got_frames = 0;
  int got_bad = 0;
  int got_no_room = 0;
  int got_ooo = 0;
  int got_raw = 0;
  int got_drop = 0;

  always @(posedge clk) begin
    if (!rst) begin
      got_frames += int'(stat.inc[STAT_RX_FRAMES]);
      got_bad += int'(stat.inc[STAT_RX_BAD_CSUM]);
      got_no_room += int'(stat.inc[STAT_RX_NO_ROOM]);
      got_ooo += int'(stat.inc[STAT_RX_OOO]);
      got_raw += int'(stat.inc[STAT_RX_RAW]);
      got_drop += int'(stat.rx_drop);
      for (int i = 0; i < StatCount; i++) begin
        if (stat.inc[i] && !(i inside {STAT_RX_FRAMES, STAT_RX_BAD_CSUM, STAT_RX_NO_ROOM,
                                       STAT_RX_OOO, STAT_RX_RAW}))
          fail($sformatf("counter %0d pulsed by the receive path", i));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  localparam bit [31:0] LocalIp = 32'h0a01_0007;

  function automatic frame_c seg(int sid, bit [7:0] flags = 8'h10, int len = 0);
    frame_c f = new();
    f.kind = FK_TCP;
    f.src_ip = sess[sid].peer_ip;
    f.dst_ip = sess[sid].local_ip;
    f.src_port = sess[sid].peer_port;
    f.dst_port = sess[sid].local_port;
    f.seq = sess[sid].rcv_nxt;
    f.ack = sess[sid].snd_una;
    f.flags = flags;
    f.window = sess[sid].peer_wnd;
    f.ts_place = TS_ALIGNED;
    f.ts_val = $urandom();
    f.ts_ecr = $urandom();
    for (int i = 0; i < len; i++) f.payload.push_back(8'($urandom()));
    return f;
  endfunction

  function automatic frame_c random_frame();
    frame_c f;
    int pick = $urandom_range(99, 0);
    int sid = $urandom_range(5, 0);
    int len = ($urandom_range(
        3, 0
    ) == 0) ? 0 : $urandom_range(
        ($urandom_range(4, 0) == 0) ? 1460 : 200, 1
    );
    f = seg(sid, 8'h10 | ((pick < 30) ? 8'h08 : 8'h00), len);
    f.vlan = ($urandom_range(3, 0) == 0);
    f.vlan_tci = 16'($urandom());
    f.ip_opt_words = ($urandom_range(4, 0) == 0) ? $urandom_range(10, 1) : 0;
    f.ts_place = ts_place_e'($urandom_range(int'(TS_LAST), 0));
    f.pad = ($urandom_range(5, 0) == 0) ? $urandom_range(12, 1) : 0;
    if (pick < 8) f.seq = f.seq + $urandom_range(3000, 1);
    else if (pick < 12) f.seq = f.seq - $urandom_range(3000, 1);
    if ($urandom_range(2, 0) == 0)
      f.ack = sess[sid].snd_una + $urandom_range(sess[sid].snd_nxt - sess[sid].snd_una, 0);
    if ($urandom_range(9, 0) == 0) f.window = 16'($urandom());
    if (pick >= 90 && pick < 92) f.bad_ip = 1'b1;
    if (pick >= 92 && pick < 94) f.bad_tcp = 1'b1;
    if (pick == 94) f.error = 1'b1;
    if (pick == 95) f.kind = FK_UDP;
    if (pick == 96) f.kind = FK_ARP;
    if (pick == 97) f.dst_port = f.dst_port + 16'd1;
    if (pick == 98) f.fragment = 1'b1;
    if (pick == 99 && len > 0) begin
      f.truncate = $urandom_range(len, 1);
      f.pad = 0;
    end
    return f;
  endfunction

  task automatic directed();
    frame_c f;
    $display("[%0d] directed: in-order data, ACKs and duplicate ACKs", cycle);
    send(seg(0, 8'h18, 100));
    send(seg(0, 8'h18, 1));
    send(seg(0, 8'h18, 16));
    send(seg(0, 8'h18, 17));
    wait_idle();
    do_commit(0, sess[0].snd_una + 32'd5000);
    f = seg(0);
    f.ack = sess[0].snd_una + 32'd1000;
    send(f);
    for (int i = 0; i < 4; i++) send(seg(0));
    f = seg(0);
    f.window = f.window + 16'd1;
    send(f);
    f = seg(0);
    f.ack = sess[0].snd_nxt + 32'd1;
    send(f);
    f = seg(0);
    f.ack = sess[0].snd_nxt;
    send(f);
    send(seg(0));

    $display("[%0d] directed: out of order, window scale, timestamps", cycle);
    f = seg(1, 8'h18, 40);
    f.seq = f.seq + 32'd100;
    send(f);
    f = seg(1, 8'h18, 40);
    f.seq = f.seq - 32'd40;
    send(f);
    for (int p = 0; p <= int'(TS_LAST); p++) begin
      f = seg(2, 8'h18, 8 + p);
      f.ts_place = ts_place_e'(p);
      send(f);
      f = seg(2, 8'h10, 0);
      f.ts_place = ts_place_e'(p);
      f.vlan = 1'b1;
      f.ip_opt_words = p;
      send(f);
    end

    $display("[%0d] directed: VLAN, IP options, padding", cycle);
    f = seg(3, 8'h18, 5);
    f.vlan = 1'b1;
    f.vlan_tci = 16'h0123;
    send(f);
    for (int w = 1; w <= 10; w++) begin
      f = seg(3, 8'h18, 3 * w);
      f.ip_opt_words = w;
      f.vlan = w[0];
      send(f);
    end
    f = seg(3, 8'h18, 3);
    f.pad = 10;
    send(f);

    $display("[%0d] directed: bad frames and raw frames", cycle);
    f = seg(4, 8'h18, 20);
    f.bad_ip = 1'b1;
    send(f);
    f = seg(4, 8'h18, 20);
    f.bad_tcp = 1'b1;
    send(f);
    f = seg(4, 8'h18, 20);
    f.error = 1'b1;
    send(f);
    f = seg(4, 8'h18, 20);
    f.truncate = 3;
    send(f);
    f = seg(4, 8'h18, 20);
    f.kind = FK_UDP;
    send(f);
    f = seg(4, 8'h18, 20);
    f.kind = FK_ARP;
    send(f);
    f = seg(4, 8'h18, 20);
    f.fragment = 1'b1;
    send(f);
    f = seg(4, 8'h18, 20);
    f.src_port = f.src_port + 16'd1;
    send(f);
    send(seg(4, 8'h18, 1460));

    $display("[%0d] directed: RST and FIN", cycle);
    f = seg(5, 8'h14);
    f.seq = f.seq + 32'h4000_0000;
    send(f);
    f = seg(5, 8'h14);
    f.seq = f.seq + 32'd1000;
    send(f);
    send(seg(5, 8'h14));
    f = seg(5, 8'h11, 0);
    f.seq = f.seq + 1;
    send(f);
    send(seg(5, 8'h19, 30));
    send(seg(5, 8'h11, 0));
    wait_idle();
  endtask

  task automatic random_phase(int count, int gaps, int ready);
    gap_max   = gaps;
    ready_pct = ready;
    for (int i = 0; i < count; i++) begin
      send(random_frame());
      while (tx_q.size() > 8) @(posedge clk);
      if (i % 200 == 199) $display("[%0d] random: %0d frames sent", cycle, i + 1);
    end
    wait_idle(200);
  endtask

  task automatic room_phase();
    frame_c f;
    $display("[%0d] room: no room for any event", cycle);
    room_mode = 1;
    repeat (10) @(posedge clk);
    send(seg(0, 8'h18, 50));
    f = seg(0, 8'h18, 50);
    f.kind = FK_ARP;
    send(f);
    send(seg(0, 8'h18, 10));
    wait_idle();
    $display("[%0d] room: limited room", cycle);
    room_mode = 2;
    room_limit = 5;
    ready_pct = 100;
    gap_max = 0;
    repeat (10) @(posedge clk);
    send(seg(0, 8'h18, 64));
    wait_idle(40);
    send(seg(0, 8'h18, 65));
    wait_idle(40);
    send(seg(0, 8'h18, 48));
    wait_idle(40);
    room_mode = 0;
    repeat (10) @(posedge clk);
  endtask

  task automatic overflow_phase();
    $display("[%0d] overflow: event port held off until the receive FIFO fills", cycle);
    ready_pct = 0;
    gap_max = 0;
    fifo_track = 1'b1;
    fifo_used = 0;
    repeat (10) @(posedge clk);
    for (int i = 0; i < 14; i++) send(seg(1, 8'h18, 1460));
    wait_idle(100);
    fifo_track = 1'b0;
    ready_pct  = 100;
    wait_idle(400);
  endtask

  task automatic handback_phase();
    $display("[%0d] handback: frames of a handed-back session go raw", cycle);
    do_handback(2);
    repeat (5) @(posedge clk);
    send(seg(2, 8'h18, 12));
    wait_idle();
    do_install(2, LocalIp, 32'h0a09_0402, 16'd40112, 16'd9443, 32'h1a2b_0000, 32'h00c0_ffee,
               16'd4000, 4'd3, 16'd65535, 4'd7, 32'h1111_2222);
    repeat (5) @(posedge clk);
    send(seg(2, 8'h18, 12));
    wait_idle();
  endtask

  // A stopped session takes ACKs but delivers no payload, and then
  // delivers from the same rcv_nxt once the stop is lifted
  task automatic stop_phase();
    $display("[%0d] stop: payload of a stopped session is not delivered", cycle);
    wait_idle();
    stopped_m[4] = 1'b1;
    install.stop[4] <= 1'b1;
    repeat (4) @(posedge clk);
    send(seg(4, 8'h18, 40));
    send(seg(4, 8'h19, 100));
    begin
      frame_c late = seg(4, 8'h18, 30);
      late.seq = late.seq + 32'd500;
      send(late);
    end
    wait_idle();
    stopped_m[4] = 1'b0;
    install.stop[4] <= 1'b0;
    repeat (4) @(posedge clk);
    send(seg(4, 8'h18, 24));
    wait_idle();
  endtask

  initial begin
    int frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 600;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    $display("[%0d] reset released", cycle);
    while (!init_done) @(posedge clk);
    $display("[%0d] init_done", cycle);

    // Sessions with different scales, windows and tuples
    for (int s = 0; s < 6; s++) begin
      do_install(s, LocalIp + 32'(s % 2), 32'h0a09_0400 + 32'(s), 16'd40000 + 16'(s), 16'd9443,
                 32'h1a2b_0000 * 32'(s + 1), 32'h00c0_ffee + 32'(s * 77), 16'd1000 + 16'(s),
                 4'(s * 2), 16'd65535, 4'(s), 32'h5000_0000 + 32'(s));
    end
    for (int s = 0; s < 6; s++) do_commit(s, sess[s].snd_una + 32'd100000);

    directed();
    random_phase(frames, 3, 100);
    random_phase(300, 0, 75);
    room_phase();
    overflow_phase();
    handback_phase();
    stop_phase();
    random_phase(200, 1, 90);

    // Drain and check
    wait_idle(400);
    if (event_q.size() != 0) fail($sformatf("%0d events never arrived", event_q.size()));
    if (ack_q.size() != 0) fail($sformatf("%0d ackupd broadcasts never arrived", ack_q.size()));
    if (got_frames != exp_frames)
      fail($sformatf("RX_FRAMES %0d, expected %0d", got_frames, exp_frames));
    if (got_bad != exp_bad) fail($sformatf("RX_BAD_CSUM %0d, expected %0d", got_bad, exp_bad));
    if (got_no_room != exp_no_room)
      fail($sformatf("RX_NO_ROOM %0d, expected %0d", got_no_room, exp_no_room));
    if (got_drop != exp_no_room)
      fail($sformatf("rx_drop pulses %0d, expected %0d", got_drop, exp_no_room));
    if (got_ooo != exp_ooo) fail($sformatf("RX_OOO %0d, expected %0d", got_ooo, exp_ooo));
    if (got_raw != exp_raw) fail($sformatf("RX_RAW %0d, expected %0d", got_raw, exp_raw));
    $display("FIGURE rx_ack_latency %0d cycles limit 6", max_ack_latency);
    $display("frames %0d, ackupd %0d, events %0d, bad %0d, no room %0d, out of order %0d, raw %0d",
             got_frames, acks_seen, events_seen, got_bad, got_no_room, got_ooo, got_raw);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
