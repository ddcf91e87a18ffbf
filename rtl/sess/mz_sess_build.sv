// Job builder

module mz_sess_build
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,

    // Request in stage A
    input job_req_t a_req,
    input sess_hdr_t hdr_rdata,
    input logic [31:0] ts_clock,

    // Session state, sampled for the request
    input seq_t iss_nxt[CfgSessions],
    input logic [15:0] iss_ip_id[CfgSessions],
    input rec_t iss_rec[CfgSessions],
    input ctr_ahead_t iss_ahead[CfgSessions],
    input seq_t snd_una[CfgSessions],
    input seq_t rcv_nxt[CfgSessions],
    input logic [31:0] ts_recent[CfgSessions],
    input seq_t wnd_edge[CfgSessions],
    input seq_t cwnd_edge[CfgSessions],
    input seq_t ring_edge[CfgSessions],
    input logic [CfgSessions-1:0] desc_avail,
    // A descriptor is free once the frames ahead have committed, a cycle old
    input logic [CfgSessions-1:0] held_desc,
    input logic [CfgSessions-1:0] msg_held,
    input logic [CfgSessions-1:0] lead_valid,
    input flight_idx_t lead_idx[CfgSessions],
    input flight_t flight[FlightDepth],

    // Job of stage B
    output job_t   b_job,
    output check_t b_chk
);
  // Fields of the open frame ahead that its follower's second variant takes
  typedef struct packed {
    job_kind_e kind;
    logic alt_used;
    seq_t seq;
    seq_t alt_seq;
    logic [15:0] ip_id;
    logic [15:0] alt_ip_id;
    logic takes_rec;
    rec_t rec_seq;
    rec_t alt_rec_seq;
    ctr_mask_t ctr_mask;
  } lead_t;

  sess_hdr_t hdr_q;
  logic [31:0] take_clock;
  seq_t take_nxt;
  logic [15:0] take_ip_id;
  rec_t take_rec;
  ctr_ahead_t take_ahead;
  seq_t take_una;
  seq_t take_rcv_nxt;
  logic [31:0] take_ts_recent;
  seq_t take_wnd_edge;
  seq_t take_cwnd_edge;
  seq_t take_ring_edge;
  logic take_desc;
  logic take_held;
  logic take_held_desc;
  logic take_lead_valid;
  flight_idx_t take_lead_idx;
  lead_t take_lead;

  // Sample the session of the request
  always_ff @(posedge clk) begin
    hdr_q <= hdr_rdata;
    take_clock <= ts_clock;
    take_nxt <= iss_nxt[a_req.sid];
    take_ip_id <= iss_ip_id[a_req.sid];
    take_rec <= iss_rec[a_req.sid];
    take_ahead <= iss_ahead[a_req.sid];
    take_una <= snd_una[a_req.sid];
    take_rcv_nxt <= rcv_nxt[a_req.sid];
    take_ts_recent <= ts_recent[a_req.sid];
    take_wnd_edge <= wnd_edge[a_req.sid];
    take_cwnd_edge <= cwnd_edge[a_req.sid];
    take_ring_edge <= ring_edge[a_req.sid];
    take_desc <= desc_avail[a_req.sid];
    take_held_desc <= held_desc[a_req.sid];
    take_held <= msg_held[a_req.sid];
    take_lead_valid <= lead_valid[a_req.sid];
    take_lead_idx <= lead_idx[a_req.sid];
    take_lead <= '{
        kind: flight[lead_idx[a_req.sid]].kind,
        alt_used: flight[lead_idx[a_req.sid]].alt_used,
        seq: flight[lead_idx[a_req.sid]].seq,
        alt_seq: flight[lead_idx[a_req.sid]].alt_seq,
        ip_id: flight[lead_idx[a_req.sid]].ip_id,
        alt_ip_id: flight[lead_idx[a_req.sid]].alt_ip_id,
        takes_rec: flight[lead_idx[a_req.sid]].takes_rec,
        rec_seq: flight[lead_idx[a_req.sid]].rec_seq,
        alt_rec_seq: flight[lead_idx[a_req.sid]].alt_rec_seq,
        ctr_mask: flight[lead_idx[a_req.sid]].ctr_mask
    };
  end

  // Add a length to a sequence number by carry select, because a 32-bit ripple add
  // behind the pick of the sequence misses the clock. The TLS overhead joins in
  // carry-save form.
  function automatic seq_t add_end(seq_t seq, logic [15:0] len, logic [15:0] extra);
    seq_t sum;
    seq_t carry;
    logic [16:0] lower;
    logic [15:0] upper_plain;
    logic [15:0] upper_carry;
    sum = seq ^ 32'(len) ^ 32'(extra);
    carry = ((seq & 32'(len)) | (seq & 32'(extra)) | (32'(len) & 32'(extra))) << 1;
    lower = 17'(sum[15:0]) + 17'(carry[15:0]);
    upper_plain = sum[31:16] + carry[31:16];
    upper_carry = sum[31:16] + carry[31:16] + 16'd1;
    return {lower[16] ? upper_carry : upper_plain, lower[15:0]};
  endfunction

  // Build the job and the ends it is checked against
  always_comb begin
    logic [15:0] pay;
    logic [15:0] overhead;
    sid_t sid;
    sid = a_req.sid;
    overhead = '0;
    if (a_req.kind == JOB_FIRE && hdr_q.mode != MODE_TCP) begin
      overhead = 16'(TlsOverhead);
    end
    pay = a_req.len + overhead;

    b_job = '0;
    b_job.kind = a_req.kind;
    b_job.sid = (a_req.kind == JOB_RAW) ? '0 : sid;
    b_job.hdr = hdr_q;
    b_job.ack = take_rcv_nxt;
    // Add the session's offset after the header register, because the header comes
    // late out of its RAM
    b_job.tsval = take_clock + hdr_q.ts_offset;
    b_job.tsecr = take_ts_recent;
    b_job.ip_id = take_ip_id;
    b_job.rec_seq = take_rec;
    b_job.ctr_ahead = take_ahead;
    b_job.spec = a_req.spec;
    b_job.trg = a_req.trg;
    b_job.tmpl = a_req.tmpl;
    b_job.tick = a_req.tick;
    b_job.ctr_mask = a_req.ctr_mask;
    b_job.hbuf_offset = a_req.hbuf_offset;
    b_job.rec_off = a_req.rec_off;
    b_job.rec_len = a_req.rec_len;
    b_job.rtx_slot = a_req.rtx_slot;
    b_job.pay_sum = a_req.rtx_sum;
    b_job.pay_len = pay;
    b_job.msg_start = a_req.msg_start;
    b_job.msg_last = a_req.msg_last;
    b_job.msg_len = a_req.msg_len;
    b_job.msg_total = a_req.msg_total;
    b_job.tag = a_req.tag;
    b_job.early = a_req.early;
    b_job.early_pair = a_req.early_pair;
    b_job.early_id = a_req.early_id;
    // The descriptor of the segment on the wire is pushed only at its commit, so the
    // check of a header fire behind it waits for that commit in the verdict. A spec =
    // none fire that finds no descriptor once the frames ahead have committed waits for
    // the same verdict before its start.
    b_job.desc_wait = take_held && a_req.kind == JOB_FIRE && a_req.spec == SPEC_NONE &&
        !take_held_desc;
    b_job.desc_late = (take_held && a_req.kind == JOB_FIRE && a_req.spec == SPEC_HEADER) ||
        b_job.desc_wait;
    b_job.tcp_flags = 8'(1 << TcpAck);
    b_job.seq = take_nxt;
    case (a_req.kind)
      JOB_FIRE: begin
        b_job.tcp_flags   = 8'((1 << TcpAck) | (1 << TcpPsh));
        b_job.takes_ip_id = 1'b1;
        b_job.takes_rec   = (hdr_q.mode != MODE_TCP);
      end
      JOB_HOST_SEG: begin
        if (a_req.msg_last) begin
          b_job.tcp_flags = 8'((1 << TcpAck) | (1 << TcpPsh));
        end
        b_job.takes_ip_id = 1'b1;
        b_job.takes_rec   = a_req.tls && a_req.msg_start;
        // The message took the record at its start and fires wait behind it, so the
        // issued record is one past the message's own until it ends
        if (a_req.tls && !a_req.msg_start) begin
          b_job.rec_seq = step_rec(take_rec, 1'b1);
        end
      end
      JOB_CTRL: begin
        b_job.takes_ip_id = 1'b1;
        if (a_req.keepalive) begin
          b_job.seq = take_una - 1'b1;
        end
      end
      JOB_RESEND: begin
        b_job.takes_ip_id = 1'b1;
        b_job.seq = a_req.rtx_seq;
      end
      default: begin
        b_job.seq = '0;
        b_job.ack = '0;
      end
    endcase

    // Second variant: the open frame ahead (a fire or a resend) aborts
    b_job.has_lead = take_lead_valid && a_req.kind != JOB_RAW;
    b_job.lead = take_lead_idx;
    b_job.alt_seq = b_job.seq;
    if (take_lead.kind == JOB_FIRE && (a_req.kind == JOB_FIRE || a_req.kind == JOB_HOST_SEG ||
                                  (a_req.kind == JOB_CTRL && !a_req.keepalive))) begin
      b_job.alt_seq = take_lead.alt_used ? take_lead.alt_seq : take_lead.seq;
    end
    b_job.alt_ip_id   = take_lead.alt_used ? take_lead.alt_ip_id : take_lead.ip_id;
    b_job.alt_rec_seq = b_job.rec_seq;
    if (take_lead.takes_rec) begin
      b_job.alt_rec_seq = take_lead.alt_used ? take_lead.alt_rec_seq : take_lead.rec_seq;
    end
    for (int c = 0; c < AppCtrs; c++) begin
      b_job.alt_ctr_ahead[c] = take_ahead[c] - 2'(take_lead.ctr_mask[c]);
    end

    b_chk.job = b_job;
    b_chk.end_seq = add_end(b_job.seq, a_req.len, overhead);
    b_chk.alt_end = add_end(b_job.alt_seq, a_req.len, overhead);
    b_chk.msg_end = add_end(b_job.seq, a_req.msg_len, '0);
    b_chk.alt_msg_end = add_end(b_job.alt_seq, a_req.msg_len, '0);
    b_chk.una = take_una;
    b_chk.wnd_edge = take_wnd_edge;
    b_chk.cwnd_edge = take_cwnd_edge;
    b_chk.ring_edge = take_ring_edge;
    // A fire behind its message's last segment passes DESC here, or waits for it
    b_chk.desc = take_desc || (take_held && a_req.kind == JOB_FIRE);
  end

  // The scheduler counts the age of the request in stage A
  logic unused_age;
  assign unused_age = ^a_req.age;
endmodule
