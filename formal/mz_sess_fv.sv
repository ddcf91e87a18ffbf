// Session table proof harness

module mz_sess_fv
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,
    input ptp_t ptp_time,

    // Registers
    input logic kill_all,
    input logic [CfgSessions-1:0] kill_sess,
    input logic [15:0] fire_wait_limit,
    input logic [31:0] drain_limit,
    input logic [15:0] timer_tick,

    // Commands: the fields that steer the session table, the rest zero
    input logic cmd_valid,
    input logic [1:0] cmd_kind,
    input logic [2:0] cmd_sid,
    input logic [1:0] cmd_mode,
    input logic [15:0] cmd_mss,
    input logic [3:0] cmd_wscale,
    input logic [7:0] cmd_floor,
    input logic [15:0] cmd_rate_burst,
    input seq_t cmd_snd_nxt,
    input logic [15:0] cmd_peer_wnd,
    input logic [7:0] cmd_rec_seq,
    input logic [7:0] cmd_ring_log2,
    input logic [15:0] cmd_len,

    // Hits
    input logic hit_valid,
    input trg_t hit_trg,
    input sid_t hit_sid,
    input gen_t hit_gen,
    input logic hit_spec,
    input ctr_mask_t hit_ctr_mask,
    input logic [TmplLenW-1:0] hit_tmpl_len,
    input logic hit_tick_first,
    input logic hit_tick_last,
    input logic hit_refuse,
    input logic [3:0] hit_reason,
    // Sessions the trigger unit names as having a hit on its way, free
    input logic [CfgSessions-1:0] hit_busy,
    input logic prep_ready,
    input logic [CfgSessions-1:0] install_block,

    // Receive path and timers
    input logic ack_valid,
    input sid_t ack_sid,
    input seq_t ack_snd_una,
    input logic [31:0] ack_peer_wnd,
    input logic ack_dup,
    input logic ack_out_of_order,
    input logic ack_rst,
    input logic ack_fin,
    input logic tmr_valid,
    input sid_t tmr_sid,
    input logic [2:0] tmr_kind,
    input logic [3:0] tmr_reason,
    input logic cwnd_valid,
    input sid_t cwnd_sid,
    input logic [31:0] cwnd_value,

    // Ring manager
    input logic rtx_valid,
    input sid_t rtx_sid,
    input seq_t rtx_seq,
    input logic [15:0] rtx_len,
    input logic [3:0] rtx_slot,
    input logic [CfgSessions-1:0] desc_avail,
    input logic [CfgSessions-1:0] desc_after_one,
    input logic [CfgSessions-1:0] desc_after_two,
    input logic ring_edge_valid,
    input sid_t ring_edge_sid,
    input logic [15:0] ring_edge_back,

    // Event and completion sinks
    input logic evt_ready,
    input logic done_ready,

    // Cipher and GHASH units
    input logic key_ready,
    input logic key_done,
    input sid_t key_done_sid,
    input logic gh_ready,
    input logic [2*CfgTemplates-1:0] gh_ready_all,

    // Frame builder
    input logic fb_ready,
    input logic [15:0] fb_copy_room,
    input logic fb_pass,
    input logic fb_end,
    input logic fb_commit
);
  localparam int unsigned Slots = 2;
  localparam int unsigned JobIds = 2 ** JobIdW;

  // Reset in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst);
    end
  end

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_cmd_if cmd ();
  mz_done_if done ();
  mz_evt_if evt ();
  mz_hit_if hit ();
  mz_install_if install ();
  mz_gen_if gen ();
  mz_fire_rpt_if fire_rpt ();
  mz_job_if job ();
  mz_prep_if prep ();
  mz_frame_done_if frame_done ();
  mz_ctr_if ctr ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_tmr_req_if tmr_req ();
  mz_resend_if resend ();
  mz_ring_stat_if ring_stat ();
  mz_aes_key_if key ();
  mz_rec_if rec ();
  mz_gh_rdy_if gh_rdy ();

  logic init_done;

  mz_sess u_sess (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_time),
      .cmd(cmd),
      .done(done),
      .evt(evt),
      .hit(hit),
      .install(install),
      .gen(gen),
      .fire_rpt(fire_rpt),
      .job(job),
      .prep(prep),
      .frame_done(frame_done),
      .ctr(ctr),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .tmr_req(tmr_req),
      .resend(resend),
      .ring_stat(ring_stat),
      .key(key),
      .rec(rec),
      .gh_rdy(gh_rdy)
  );

  // Key schedule and precompute status
  always_comb begin
    key.ready = key_ready;
    key.done = key_done;
    key.done_sid = key_done_sid;
    key.h = '0;
    gh_rdy.ready = gh_ready;
    gh_rdy.ready_all = gh_ready_all;
  end

  // Registers
  always_comb begin
    cfg.ready = 1'b1;
    cfg.enable = 1'b1;
    cfg.kill_all = kill_all;
    cfg.kill_sess = kill_sess;
    cfg.tod_offset = '0;
    cfg.timer_tick = timer_tick;
    cfg.rto_init = '0;
    cfg.rto_min = '0;
    cfg.rto_max = '0;
    cfg.retry_limit = '0;
    cfg.delack = '0;
    cfg.keepalive_idle = '0;
    cfg.keepalive_intvl = '0;
    cfg.keepalive_probes = '0;
    cfg.persist = '0;
    cfg.fire_wait_limit = fire_wait_limit;
    cfg.handback_drain_limit = drain_limit;
    cfg.ts_shift = 32'd20;
  end

  // Commands for the session table, held until taken
  logic [CmdMaxWords-1:0][AxiDataW-1:0] cmd_words;
  cmd_install_w0_t inst_w0;
  cmd_install_w2_t inst_w2;
  cmd_install_w3_t inst_w3;
  cmd_install_w7_t inst_w7;
  cmd_send_t send_w0;
  cmd_handback_t hb_w0;
  opcode_e cmd_opcode;

  always_comb begin
    unique case (cmd_kind)
      2'd0: cmd_opcode = OP_SESS_INSTALL;
      2'd1: cmd_opcode = OP_SESS_HANDBACK;
      2'd2: cmd_opcode = OP_HOST_SEND;
      default: cmd_opcode = OP_RAW_SEND;
    endcase
    inst_w0 = '0;
    inst_w0.opcode = cmd_opcode;
    inst_w0.words = 8'd8;
    inst_w0.sid = sid_t'(cmd_sid);
    inst_w0.mode = mode_e'(cmd_mode);
    inst_w0.mss = cmd_mss;
    inst_w0.peer_wscale = cmd_wscale;
    inst_w0.cwnd_floor = cmd_floor;
    inst_w0.rate_burst = cmd_rate_burst;
    inst_w0.rate_period = 16'd1;
    inst_w2 = '0;
    inst_w2.snd_nxt = cmd_snd_nxt;
    inst_w3 = '0;
    inst_w3.peer_wnd = cmd_peer_wnd;
    inst_w3.rcv_wnd = 16'hffff;
    inst_w3.rec_seq = rec_t'(cmd_rec_seq);
    inst_w7 = '0;
    inst_w7.ring_log2 = cmd_ring_log2;
    send_w0 = '0;
    send_w0.opcode = cmd_opcode;
    send_w0.words = 8'd1;
    send_w0.sid = sid_t'(cmd_sid);
    send_w0.len = cmd_len;
    hb_w0 = '0;
    hb_w0.opcode = cmd_opcode;
    hb_w0.words = 8'd1;
    hb_w0.sid = sid_t'(cmd_sid);
    cmd_words = '0;
    unique case (cmd_kind)
      2'd0: begin
        cmd_words[0] = inst_w0;
        cmd_words[2] = inst_w2;
        cmd_words[3] = inst_w3;
        cmd_words[7] = inst_w7;
      end
      2'd1: cmd_words[0] = hb_w0;
      default: cmd_words[0] = send_w0;
    endcase
  end

  always_comb begin
    cmd.valid  = cmd_valid;
    cmd.words  = cmd_words;
    cmd.nwords = (cmd_kind == 2'd0) ? 4'd8 : 4'd1;
  end

  // Hits of live templates, held until taken
  always_comb begin
    hit.valid = hit_valid;
    hit.trg = hit_trg;
    hit.tmpl = '0;
    hit.sid = hit_sid;
    hit.gen = hit_gen;
    hit.spec = spec_e'(hit_spec);
    hit.ctr_mask = hit_ctr_mask;
    hit.tmpl_len = hit_tmpl_len;
    hit.tick = '0;
    hit.tick_first = hit_tick_first;
    hit.tick_last = hit_tick_last;
    hit.refuse = hit_refuse;
    hit.reason = refuse_reason_e'(hit_reason);
    hit.busy = hit_busy;
    prep.ready = prep_ready;
    gen.install_block = install_block;
    gen.stamp_next = '0;
  end

  always_comb begin
    if (hit_valid) begin
      assume (32'(hit_sid) < CfgSessions);
      assume (hit_tmpl_len >= TmplLenW'(1) && hit_tmpl_len <= TmplLenW'(MaxTmplBytes));
      assume (hit_reason <= 4'(RSN_DESC));
    end
  end

  // Acknowledgments move snd_una forward, never past what has committed
  always_comb begin
    ackupd.valid = ack_valid;
    ackupd.sid = ack_sid;
    ackupd.una_valid = (ack_snd_una != u_sess.snd_una[ack_sid[1:0]]);
    ackupd.snd_una = ack_snd_una;
    ackupd.peer_wnd = ack_peer_wnd;
    ackupd.rcv_nxt = '0;
    ackupd.ts_recent = '0;
    ackupd.dup_ack = ack_dup;
    ackupd.dup_count = '0;
    ackupd.ts_present = 1'b0;
    ackupd.ts_ecr = '0;
    ackupd.rtt_valid = 1'b0;
    ackupd.rtt_sample = '0;
    ackupd.data_in_order = 1'b0;
    ackupd.out_of_order = ack_out_of_order;
    ackupd.rst = ack_rst;
    ackupd.fin = ack_fin;
  end

  always_comb begin
    if (ack_valid) begin
      assume (32'(ack_sid) < CfgSessions);
      assume ((ack_snd_una - u_sess.snd_una[ack_sid[1:0]]) <=
              (u_sess.com_nxt[ack_sid[1:0]] - u_sess.snd_una[ack_sid[1:0]]));
    end
  end

  // Timer requests, held until taken
  always_comb begin
    tmr_req.valid = tmr_valid;
    tmr_req.sid = tmr_sid;
    tmr_req.kind = tmr_req_e'(tmr_kind);
    tmr_req.reason = handback_reason_e'(tmr_reason);
    tmr_req.cwnd_valid = cwnd_valid;
    tmr_req.cwnd_sid = cwnd_sid;
    tmr_req.cwnd = cwnd_value;
  end

  always_comb begin
    if (tmr_valid) begin
      assume (32'(tmr_sid) < CfgSessions);
      assume (tmr_kind <= 3'(TMR_HANDBACK));
      assume (tmr_reason <= 4'(HB_DRAIN_LIMIT));
    end
    if (cwnd_valid) begin
      assume (32'(cwnd_sid) < CfgSessions);
    end
  end

  // DDR answers every committed ring write in the next cycle
  logic resp_valid;
  sid_t resp_sid;
  logic [15:0] resp_low;

  always_ff @(posedge clk) begin
    if (rst) begin
      resp_valid <= 1'b0;
    end else begin
      resp_valid <= txcommit.valid && txcommit.pay_len != 16'd0 &&
          (txcommit.kind == JOB_FIRE || txcommit.kind == JOB_HOST_SEG);
    end
    resp_sid <= txcommit.sid;
    resp_low <= 16'(txcommit.seq + seq_t'(txcommit.pay_len));
  end

  // Resends ready to schedule, held until taken
  always_comb begin
    resend.rdy_valid = rtx_valid;
    resend.rdy_sid = rtx_sid;
    resend.rdy_seq = rtx_seq;
    resend.rdy_len = rtx_len;
    resend.rdy_sum = '0;
    resend.rdy_slot = rtx_slot;
    resend.rd_start = 1'b0;
    resend.rd_slot = '0;
    resend.data_valid = 1'b0;
    resend.data_ready = 1'b0;
    resend.data = '0;
    resend.keep = '0;
    resend.last = 1'b0;
    resend.dry = 1'b0;
    resend.rd_done = 1'b0;
    ring_stat.desc_avail = desc_avail;
    ring_stat.desc_after_one = desc_after_one & desc_avail;
    ring_stat.desc_after_two = desc_after_two & desc_after_one & desc_avail;
    ring_stat.resp_valid = resp_valid;
    ring_stat.resp_sid = resp_sid;
    ring_stat.resp_low = resp_low;
    ring_stat.rd_busy = '0;
    ring_stat.edge_valid = ring_edge_valid && 32'(ring_edge_sid) < CfgSessions;
    ring_stat.edge_sid = ring_edge_sid;
    ring_stat.edge_seq = u_sess.snd_una[ring_edge_sid[1:0]] +
        u_sess.u_table.ring_size[ring_edge_sid[1:0]] - 32'(ring_edge_back);
  end

  always_comb begin
    if (rtx_valid) begin
      assume (32'(rtx_sid) < CfgSessions);
      assume (rtx_len >= 16'd1 && rtx_len <= 16'd1460);
    end
  end

  assign evt.ready  = evt_ready;
  assign done.ready = done_ready;

  // Sources hold valid and payload until taken
  logic hold_cmd;
  logic hold_hit;
  logic hold_tmr;
  logic hold_rtx;
  logic [2+3+2+16+4+8+16+SeqW+16+8+8+16-1:0] cmd_q;
  logic [TrgW+SidW+GenW+1+AppCtrs+TmplLenW+2+1+4-1:0] hit_q;
  logic [SidW+3+4-1:0] tmr_q;
  logic [SidW+SeqW+16+4-1:0] rtx_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_cmd <= 1'b0;
      hold_hit <= 1'b0;
      hold_tmr <= 1'b0;
      hold_rtx <= 1'b0;
    end else begin
      hold_cmd <= cmd.valid && !cmd.ready;
      hold_hit <= hit.valid && !hit.ready;
      hold_tmr <= tmr_req.valid && !tmr_req.ready;
      hold_rtx <= resend.rdy_valid && !resend.rdy_ready;
    end
    cmd_q <= {
      cmd_kind,
      cmd_sid,
      cmd_mode,
      cmd_mss,
      cmd_wscale,
      cmd_floor,
      cmd_rate_burst,
      cmd_snd_nxt,
      cmd_peer_wnd,
      cmd_rec_seq,
      cmd_ring_log2,
      cmd_len
    };
    hit_q <= {
      hit_trg,
      hit_sid,
      hit_gen,
      hit_spec,
      hit_ctr_mask,
      hit_tmpl_len,
      hit_tick_first,
      hit_tick_last,
      hit_refuse,
      hit_reason
    };
    tmr_q <= {tmr_sid, tmr_kind, tmr_reason};
    rtx_q <= {rtx_sid, rtx_seq, rtx_len, rtx_slot};
  end

  always_comb begin
    if (hold_cmd) begin
      assume (cmd_valid && cmd_q == {
        cmd_kind,
        cmd_sid,
        cmd_mode,
        cmd_mss,
        cmd_wscale,
        cmd_floor,
        cmd_rate_burst,
        cmd_snd_nxt,
        cmd_peer_wnd,
        cmd_rec_seq,
        cmd_ring_log2,
        cmd_len
      });
    end
    if (hold_hit) begin
      assume (hit_valid && hit_q == {
        hit_trg,
        hit_sid,
        hit_gen,
        hit_spec,
        hit_ctr_mask,
        hit_tmpl_len,
        hit_tick_first,
        hit_tick_last,
        hit_refuse,
        hit_reason
      });
    end
    if (hold_tmr) begin
      assume (tmr_valid && tmr_q == {tmr_sid, tmr_kind, tmr_reason});
    end
    if (hold_rtx) begin
      assume (rtx_valid && rtx_q == {rtx_sid, rtx_seq, rtx_len, rtx_slot});
    end
  end

  // Frame builder: two slots, frames end in job order. A fire passes its
  // checksum beat only with a good verdict when it speculates, commits only
  // after it passed, and a resend may end aborted. The second variant is
  // taken when its lead frame aborted, and waits until the lead is decided.
  typedef struct packed {
    job_id_t id;
    job_kind_e kind;
    sid_t sid;
    spec_e spec;
    seq_t seq;
    rec_t rec;
    logic [15:0] pay_len;
    logic [7:0] tcp_flags;
    logic passed;
  } frame_t;

  frame_t slot[Slots];
  logic [1:0] count;
  logic [JobIds-1:0] lead_known;
  logic [JobIds-1:0] lead_aborted;
  logic [JobIds-1:0] verdict_seen;
  logic [JobIds-1:0] verdict_ok;
  logic alt_wait;
  logic use_alt;
  logic accept;
  logic pass;
  logic finish;
  logic commit;
  frame_t head;
  frame_t incoming;

  assign head = slot[0];
  assign alt_wait = job.alt_valid && !lead_known[job.alt_lead_id];
  assign use_alt = job.alt_valid && lead_aborted[job.alt_lead_id];
  assign job.ready = fb_ready && init_done && (count < 2'(Slots)) && !alt_wait;
  assign job.copy_room = fb_copy_room;
  assign accept = job.valid && job.ready;

  always_comb begin
    incoming.id = job.id;
    incoming.kind = job.kind;
    incoming.sid = job.sid;
    incoming.spec = job.spec;
    incoming.seq = use_alt ? job.alt_seq : job.seq;
    incoming.rec = use_alt ? job.alt_rec_seq : job.rec_seq;
    incoming.pay_len = job.pay_len;
    incoming.tcp_flags = job.tcp_flags;
    incoming.passed = 1'b0;
  end

  // Pass and end of the head frame
  assign pass = fb_pass && (count != '0) && !head.passed &&
      (head.kind == JOB_FIRE || head.kind == JOB_HOST_SEG || head.kind == JOB_CTRL) &&
      !(head.kind == JOB_FIRE && head.spec == SPEC_HEADER &&
        !(verdict_seen[head.id] && verdict_ok[head.id]));
  assign finish = fb_end && (count != '0) && !pass;

  always_comb begin
    unique case (head.kind)
      JOB_FIRE: commit = head.passed && fb_commit;
      JOB_RESEND: commit = fb_commit;
      default: commit = 1'b1;
    endcase
  end

  // A fire that did not pass must end aborted
  always_comb begin
    if (finish && head.kind == JOB_FIRE && !head.passed) begin
      assume (!fb_commit);
    end
  end

  always_comb begin
    frame_done.pass_valid = pass;
    frame_done.pass_id = head.id;
    frame_done.valid = finish;
    frame_done.id = head.id;
    frame_done.kind = head.kind;
    frame_done.sid = head.sid;
    frame_done.committed = commit;
    frame_done.stale = 1'b0;
    frame_done.seq = head.seq;
    frame_done.pay_len = head.pay_len;
    frame_done.pay_sum = '0;
    frame_done.ctr_mask = '0;
    frame_done.time_first_beat = ptp_time;
    frame_done.tod_bcd = '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
      lead_known <= '0;
      lead_aborted <= '0;
      verdict_seen <= '0;
    end else begin
      if (finish) begin
        slot[0] <= slot[1];
      end else if (pass) begin
        slot[0].passed <= 1'b1;
      end
      if (accept) begin
        slot[(finish&&count!='0)?count[0]-1'b1 : count[0]] <= incoming;
      end
      count <= count + 2'(accept) - 2'(finish);
      for (int v = 0; v < JobIds; v++) begin
        if ((finish || pass) && head.id == job_id_t'(v)) begin
          lead_known[v]   <= 1'b1;
          lead_aborted[v] <= finish && !commit;
        end else if (accept && job.id == job_id_t'(v)) begin
          lead_known[v]   <= 1'b0;
          lead_aborted[v] <= 1'b0;
        end
        if (job.go_valid && job.go_id == job_id_t'(v)) begin
          verdict_seen[v] <= 1'b1;
        end else if (finish && head.id == job_id_t'(v)) begin
          verdict_seen[v] <= 1'b0;
        end
      end
    end
    if (job.go_valid) begin
      verdict_ok[job.go_id] <= job.go_ok;
    end
  end

  // Committed data frames of a session, as the frame builder reports them
  logic data_commit;
  sid_t commit_sid;
  logic [1:0] commit_idx;
  seq_t commit_nxt;
  rec_t commit_rec;
  mode_e commit_mode;

  // The session registers the frame end on entry, so look at each commit a cycle
  // after the frame builder reports it
  logic data_commit_q;
  frame_t commit_head;

  always_ff @(posedge clk) begin
    if (rst) begin
      data_commit_q <= 1'b0;
    end else begin
      data_commit_q <= finish && commit && (head.kind == JOB_FIRE || head.kind == JOB_HOST_SEG);
    end
    commit_head <= head;
  end

  assign data_commit = data_commit_q;
  assign commit_sid  = commit_head.sid;
  assign commit_idx  = commit_head.sid[1:0];
  assign commit_nxt  = u_sess.com_nxt[commit_idx];
  assign commit_rec  = u_sess.com_rec[commit_idx];
  assign commit_mode = u_sess.mode[commit_idx];

`ifdef MZ_FV_SEQ
  // Committed snd_nxt moves only with a whole frame or an install
  logic [CfgSessions-1:0] nxt_moved_ok;
  logic [CfgSessions-1:0] rec_moved_ok;
  logic [CfgSessions-1:0] rec_commit_late;
  seq_t nxt_q[CfgSessions];
  rec_t rec_q[CfgSessions];

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      nxt_q[s] <= u_sess.com_nxt[s];
      rec_q[s] <= u_sess.com_rec[s];
      nxt_moved_ok[s] <= (data_commit && commit_sid == sid_t'(s)) ||
          (u_sess.inst_valid && u_sess.inst_sid == sid_t'(s));
      // The committed record steps a cycle after the commit
      rec_commit_late[s] <= data_commit && commit_sid == sid_t'(s);
      rec_moved_ok[s] <= (data_commit && commit_sid == sid_t'(s)) || rec_commit_late[s] ||
          (u_sess.inst_valid && u_sess.inst_sid == sid_t'(s));
    end
  end

  logic seq_moved_bad;
  logic rec_moved_bad;

  always_comb begin
    seq_moved_bad = 1'b0;
    rec_moved_bad = 1'b0;
    for (int s = 0; s < CfgSessions; s++) begin
      if (u_sess.com_nxt[s] != nxt_q[s] && !nxt_moved_ok[s]) begin
        seq_moved_bad = 1'b1;
      end
      if (u_sess.com_rec[s] != rec_q[s] && !rec_moved_ok[s]) begin
        rec_moved_bad = 1'b1;
      end
    end
  end

  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= !rst;
  end

  a_seq_whole_frames :
  assert property (@(posedge clk) rst || !past_valid || !seq_moved_bad);

  a_rec_whole_frames :
  assert property (@(posedge clk) rst || !past_valid || !rec_moved_bad);

  // A committed frame starts where the committed sequence space ends
  a_seq_contiguous :
  assert property (@(posedge clk) rst || !data_commit || commit_head.seq == commit_nxt);
`endif

`ifdef MZ_FV_REC
  // A committed record-bearing frame of a TLS session uses the next record,
  // which then counts as used: fires and the last segment of a message
  // close their record
  a_rec_in_order :
  assert property (@(posedge clk) rst || !data_commit || commit_mode == MODE_TCP ||
                   commit_head.rec == commit_rec);

`endif

`ifdef MZ_FV_RING
  // Payload copied to the ring stays within one ring size of snd_una: a fire
  // from its checksum beat on, a host segment from the start of its frame
  logic [CfgSessions-1:0][4:0] ring_log2_q;
  logic ring_write;
  frame_t ring_frame;
  seq_t ring_una;
  seq_t ring_span;

  cmd_install_w7_t taken_w7;

  assign taken_w7 = cmd_install_w7_t'(u_sess.inst_words[7]);

  always_ff @(posedge clk) begin
    if (u_sess.inst_valid) begin
      ring_log2_q[u_sess.inst_sid[1:0]] <= taken_w7.ring_log2[4:0];
    end
  end

  assign ring_write = (pass && head.kind == JOB_FIRE) || (accept && incoming.kind == JOB_HOST_SEG);
  assign ring_frame = (pass && head.kind == JOB_FIRE) ? head : incoming;
  assign ring_una   = u_sess.snd_una[ring_frame.sid[1:0]];
  assign ring_span  = ring_frame.seq + 32'(ring_frame.pay_len) - ring_una;

  a_ring_room :
  assert property (@(posedge clk) rst || !ring_write ||
                   33'(ring_span) <= (33'd1 << ring_log2_q[ring_frame.sid[1:0]]));
`endif

`ifdef MZ_FV_COVER
  // Reach of the bounded runs
  c_fire_commit :
  cover property (@(posedge clk) !rst && data_commit && commit_head.kind == JOB_FIRE);

  c_segment_commit :
  cover property (@(posedge clk) !rst && data_commit && commit_head.kind == JOB_HOST_SEG);

  c_tls_commit :
  cover property (@(posedge clk) !rst && data_commit && commit_mode != MODE_TCP);

  c_abort :
  cover property (@(posedge clk) !rst && finish && !commit && head.kind == JOB_FIRE);
`endif
endmodule
