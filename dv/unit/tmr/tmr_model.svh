// Reference model of the timers and congestion control

typedef struct {
  int sid;
  int kind;
  int reason;
  longint tick;
} exp_tmr_t;

typedef struct {
  int sid;
  bit [31:0] seq;
  int kind;
  longint tick;
} exp_rtx_t;

typedef struct {
  int sid;
  bit [31:0] cwnd;
  longint tick;
} exp_cwnd_t;

typedef struct {
  bit [31:0] rto_init;
  bit [31:0] rto_min;
  bit [31:0] rto_max;
  int retry_limit;
  bit [31:0] delack;
  bit [31:0] ka_idle;
  bit [31:0] ka_intvl;
  int ka_probes;
  bit [31:0] persist;
} model_cfg_t;

class tmr_session;
  bit active;
  longint mss;
  longint floor;
  bit [31:0] una;
  bit [31:0] nxt;
  bit short_wnd;
  bit closing;
  longint cwnd;
  longint ssthresh;
  longint bytes_acked;
  bit in_recovery;
  bit rto_recovery;
  bit [31:0] recover;
  int dup_count;
  bit rtx_on;
  bit [31:0] rtx_deadline;
  int backoff;
  longint rto;
  longint rto_cur;
  bit rtt_seen;
  longint srtt8;
  longint rttvar4;
  bit timed;
  bit [31:0] timed_end;
  bit [31:0] timed_start;
  bit delack_count;
  bit delack_on;
  bit [31:0] delack_deadline;
  bit persist_on;
  bit persist_fired;
  bit [31:0] persist_deadline;
  longint persist_intvl;
  bit [31:0] ka_start;
  int ka_probes;
endclass

class tmr_model;
  localparam longint WindowMax = 64'hffff_ffff;
  localparam longint MaxAge = 64'h7fff_ffff;

  model_cfg_t cfg;
  tmr_session sess[];
  exp_tmr_t exp_tmr[$];
  exp_rtx_t exp_rtx[$];
  exp_cwnd_t exp_cwnd[$];
  longint now;
  // Sessions whose next segment the session table holds back
  bit hold[];

  function new(int sessions);
    sess = new[sessions];
    hold = new[sessions];
    foreach (sess[s]) begin
      sess[s] = new();
    end
    now = 0;
  endfunction

  // Serial-number order
  static function bit serial_ge(bit [31:0] a, bit [31:0] b);
    bit [31:0] d;
    d = a - b;
    return d[31] == 1'b0;
  endfunction

  // Ticks from a 32-bit time to now, modulo 2^32
  function longint elapsed(bit [31:0] since);
    bit [31:0] d;
    d = now[31:0] - since;
    return longint'(d);
  endfunction

  // Bytes from b to a, modulo 2^32
  static function longint span(bit [31:0] a, bit [31:0] b);
    bit [31:0] d;
    d = a - b;
    return longint'(d);
  endfunction

  static function longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  static function longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function void push_tmr(int sid, int kind, int reason);
    exp_tmr_t e;
    e.sid = sid;
    e.kind = kind;
    e.reason = reason;
    e.tick = now;
    exp_tmr.push_back(e);
  endfunction

  function void push_rtx(int sid, bit [31:0] seq, int kind);
    exp_rtx_t e;
    e.sid  = sid;
    e.seq  = seq;
    e.kind = kind;
    e.tick = now;
    exp_rtx.push_back(e);
  endfunction

  function void handback(int sid, int reason);
    push_tmr(sid, mz_pkg::TMR_HANDBACK, reason);
    sess[sid].active = 0;
  endfunction

  // Apply a new window with the floor, and report a change
  function void set_cwnd(int sid, longint value);
    tmr_session s = sess[sid];
    longint old = s.cwnd;
    exp_cwnd_t e;
    if (value > WindowMax) value = WindowMax;
    if (value < 0) value = 0;
    s.cwnd = max2(value, s.floor);
    if (s.cwnd != old) begin
      e.sid  = sid;
      e.cwnd = s.cwnd[31:0];
      e.tick = now;
      exp_cwnd.push_back(e);
    end
  endfunction

  // RFC 6298 estimator with SRTT and RTTVAR scaled by 8 and 4
  function void rtt_sample(int sid, longint r);
    tmr_session s = sess[sid];
    longint rto;
    if (r > MaxAge) r = MaxAge;
    if (!s.rtt_seen) begin
      s.srtt8   = r * 8;
      s.rttvar4 = r * 2;
    end else begin
      longint delta = s.srtt8 / 8 - r;
      if (delta < 0) delta = -delta;
      s.rttvar4 = s.rttvar4 - s.rttvar4 / 4 + delta;
      s.srtt8   = s.srtt8 - s.srtt8 / 8 + r;
    end
    s.rtt_seen = 1;
    rto = s.srtt8 / 8 + max2(1, s.rttvar4);
    if (rto > cfg.rto_max) rto = cfg.rto_max;
    else if (rto < cfg.rto_min) rto = cfg.rto_min;
    s.rto = rto;
  endfunction

  function void install(int sid, int mss, int floor_segs, bit [31:0] snd_nxt, bit [31:0] peer_wnd);
    tmr_session s = sess[sid];
    s.active = 1;
    s.mss = mss;
    s.floor = longint'(floor_segs) * mss;
    s.una = snd_nxt;
    s.nxt = snd_nxt;
    s.short_wnd = peer_wnd < mss;
    s.closing = 0;
    s.cwnd = max2(10 * longint'(mss), s.floor);
    s.ssthresh = WindowMax;
    s.bytes_acked = 0;
    s.in_recovery = 0;
    s.rto_recovery = 0;
    s.recover = 0;
    s.dup_count = 0;
    s.rtx_on = 0;
    s.rtx_deadline = 0;
    s.backoff = 0;
    s.rto = cfg.rto_init;
    s.rto_cur = cfg.rto_init;
    s.rtt_seen = 0;
    s.srtt8 = 0;
    s.rttvar4 = 0;
    s.timed = 0;
    s.delack_count = 0;
    s.delack_on = 0;
    s.persist_on = 0;
    s.persist_fired = 0;
    s.persist_intvl = 0;
    s.persist_deadline = 0;
    s.ka_start = now;
    s.ka_probes = 0;
  endfunction

  function void release_session(int sid);
    sess[sid].active = 0;
  endfunction

  function void ddr_error(int sid);
    if (sess[sid].active) handback(sid, mz_pkg::HB_DDR_ERROR);
  endfunction

  function void commit(int sid, bit [31:0] snd_nxt, bit data, bit resend);
    tmr_session s = sess[sid];
    if (!s.active) return;
    s.nxt = snd_nxt;
    s.delack_count = 0;
    s.delack_on = 0;
    if (data && !s.timed) begin
      s.timed = 1;
      s.timed_end = snd_nxt;
      s.timed_start = now;
    end
    if ((data || resend) && !s.rtx_on) begin
      s.rtx_on = 1;
      s.rtx_deadline = now + s.rto_cur;
    end
    if (data) begin
      s.persist_on = 0;
      if (!s.persist_fired) s.persist_intvl = 0;
      s.persist_fired = 0;
    end
  endfunction

  function void segment(int sid, bit una_valid, bit [31:0] ack, bit [31:0] wnd, bit dup,
                        bit in_order, bit rst, bit fin);
    tmr_session s = sess[sid];
    bit new_data;
    longint acked;
    longint flight;
    if (!s.active) return;
    if (rst) begin
      handback(sid, mz_pkg::HB_RST);
      return;
    end
    s.ka_start = now;
    s.ka_probes = 0;
    s.short_wnd = wnd < s.mss;
    flight = span(s.nxt, s.una);
    new_data = una_valid && ack != s.una && serial_ge(ack, s.una);

    if (new_data) begin
      acked = span(ack, s.una);
      s.una = ack;
      s.dup_count = 0;
      s.backoff = 0;
      if (s.timed && serial_ge(ack, s.timed_end)) begin
        rtt_sample(sid, elapsed(s.timed_start));
        s.timed = 0;
      end
      s.rto_cur = s.rto;
      if (s.in_recovery) begin
        if (serial_ge(ack, s.recover)) begin
          s.in_recovery = 0;
          s.bytes_acked = 0;
          set_cwnd(sid, s.ssthresh);
        end else begin
          push_rtx(sid, ack, mz_pkg::RTX_FAST);
          s.timed = 0;
          s.bytes_acked = 0;
          set_cwnd(sid, max2(s.cwnd - acked, 0) + ((acked >= s.mss) ? s.mss : 0));
        end
      end else begin
        if (s.cwnd < s.ssthresh) begin
          s.bytes_acked = 0;
          set_cwnd(sid, s.cwnd + min2(acked, s.mss));
        end else begin
          s.bytes_acked += acked;
          if (s.bytes_acked >= s.cwnd) begin
            s.bytes_acked -= s.cwnd;
            set_cwnd(sid, s.cwnd + s.mss);
          end
        end
        // Go back N after a timeout
        if (s.rto_recovery) begin
          if (serial_ge(ack, s.recover)) begin
            s.rto_recovery = 0;
          end else begin
            push_rtx(sid, ack, mz_pkg::RTX_RTO);
            s.timed = 0;
          end
        end
      end
      if (ack == s.nxt) begin
        s.rtx_on = 0;
      end else begin
        s.rtx_on = 1;
        s.rtx_deadline = now + s.rto_cur;
      end
    end else if (dup && !s.rto_recovery) begin
      if (s.in_recovery) begin
        s.bytes_acked = 0;
        set_cwnd(sid, s.cwnd + s.mss);
      end else if (s.dup_count == 2) begin
        s.dup_count = 3;
        s.ssthresh = max2(flight / 2, 2 * s.mss);
        s.recover = s.nxt;
        s.in_recovery = 1;
        s.timed = 0;
        s.bytes_acked = 0;
        push_rtx(sid, s.una, mz_pkg::RTX_FAST);
        set_cwnd(sid, s.ssthresh + 3 * s.mss);
      end else begin
        s.dup_count++;
      end
    end

    // The persist interval restarts from PERSIST only once the window reaches a segment
    if (!s.short_wnd) begin
      s.persist_on = 0;
      s.persist_intvl = 0;
    end else if (s.nxt != s.una) begin
      s.persist_on = 0;
    end

    if (in_order) begin
      if (s.delack_count && !(fin && !s.closing)) begin
        s.delack_count = 0;
        s.delack_on = 0;
        push_tmr(sid, mz_pkg::TMR_ACK_NOW, 0);
      end else begin
        s.delack_count = !s.delack_count;
        s.delack_on = 1;
        s.delack_deadline = now + cfg.delack;
      end
    end

    // A FIN drains the started message with every timer still running
    if (fin && !s.closing) begin
      s.closing = 1;
      push_tmr(sid, mz_pkg::TMR_HANDBACK, mz_pkg::HB_FIN);
    end
  endfunction

  // One timer tick: every session in order
  function void tick(longint tick_now);
    now = tick_now;
    foreach (sess[sid]) visit(sid);
  endfunction

  function void visit(int sid);
    tmr_session s = sess[sid];
    bit rto_due;
    bit ka_due;
    longint age;
    longint limit;
    if (!s.active) return;
    rto_due = s.rtx_on && serial_ge(now, s.rtx_deadline);
    age = elapsed(s.ka_start);
    limit = (s.ka_probes == 0) ? cfg.ka_idle : cfg.ka_intvl;
    ka_due = cfg.ka_idle != 0 && age >= limit;

    if (rto_due && s.backoff + 1 >= cfg.retry_limit) begin
      handback(sid, mz_pkg::HB_RETRIES);
      return;
    end
    if (ka_due && s.ka_probes >= cfg.ka_probes) begin
      handback(sid, mz_pkg::HB_KEEPALIVE);
      return;
    end

    if (rto_due) begin
      push_rtx(sid, s.una, mz_pkg::RTX_RTO);
      s.ssthresh = max2(span(s.nxt, s.una) / 2, 2 * s.mss);
      s.bytes_acked = 0;
      set_cwnd(sid, s.mss);
      s.backoff = min2(s.backoff + 1, 255);
      s.in_recovery = 0;
      s.rto_recovery = 1;
      s.recover = s.nxt;
      s.dup_count = 0;
      s.timed = 0;
      s.rto_cur = min2(s.rto_cur * 2, cfg.rto_max);
      s.rtx_deadline = now + s.rto_cur;
    end

    if (ka_due) begin
      push_tmr(sid, mz_pkg::TMR_KEEPALIVE, 0);
      s.ka_probes++;
      s.ka_start = now;
    end else if (s.persist_on && serial_ge(now, s.persist_deadline)) begin
      push_tmr(sid, mz_pkg::TMR_PERSIST, 0);
      s.persist_fired = 1;
      s.persist_intvl = min2(s.persist_intvl * 2, cfg.rto_max);
      s.persist_deadline = now + s.persist_intvl;
    end else if (s.delack_on && serial_ge(now, s.delack_deadline)) begin
      push_tmr(sid, mz_pkg::TMR_ACK_NOW, 0);
      s.delack_count = 0;
      s.delack_on = 0;
    end
    if (!ka_due && age > MaxAge) s.ka_start = now - MaxAge;

    // Persist starts at a visit that finds a held segment, a short window and nothing in flight
    if (!s.persist_on && hold[sid] && s.short_wnd && s.nxt == s.una) begin
      if (s.persist_intvl == 0) s.persist_intvl = cfg.persist;
      s.persist_on = 1;
      s.persist_fired = 0;
      s.persist_deadline = now + s.persist_intvl;
    end
  endfunction
endclass
