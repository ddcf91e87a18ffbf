// Session table unit

module mz_sess
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,
    input ptp_t ptp_time,
    mz_cmd_if.dst cmd,
    mz_done_if.src done,
    mz_evt_if.src evt,
    mz_hit_if.dst hit,
    mz_install_if.src install,
    mz_gen_if.dst gen,
    mz_fire_rpt_if.src fire_rpt,
    mz_job_if.src job,
    mz_prep_if.src prep,
    mz_frame_done_if.dst frame_done,
    mz_ctr_if.src ctr,
    mz_txcommit_if.src txcommit,
    mz_ackupd_if.dst ackupd,
    mz_tmr_req_if.dst tmr_req,
    mz_resend_if.sched resend,
    mz_ring_stat_if.dst ring_stat,
    mz_aes_key_if.src key,
    mz_rec_if.sess rec,
    mz_gh_rdy_if.sess gh_rdy
);
  localparam int unsigned CountW = $clog2(FlightDepth + 1);

  // Session state
  sess_state_e state[CfgSessions];
  logic [CfgSessions-1:0] sess_active;
  logic [CfgSessions-1:0] sess_live;
  sess_state_e fire_state[CfgSessions];
  gen_t sess_gen[CfgSessions];
  mode_e mode[CfgSessions];
  logic [15:0] mss[CfgSessions];
  logic [3:0] peer_wscale[CfgSessions];
  seq_t snd_una[CfgSessions];
  logic [31:0] peer_wnd[CfgSessions];
  seq_t rcv_nxt[CfgSessions];
  logic [31:0] ts_recent[CfgSessions];
  seq_t wnd_edge[CfgSessions];
  seq_t cwnd_edge[CfgSessions];
  seq_t ring_edge[CfgSessions];

  logic inst_valid;
  sid_t inst_sid;
  logic [CmdMaxWords-1:0][AxiDataW-1:0] inst_words;
  logic hdr_re;
  sid_t hdr_raddr;
  sess_hdr_t hdr_rdata;

  // Sends
  logic send_push;
  logic send_raw;
  sid_t send_sid;
  tag_t send_tag;
  logic [HbufAddrW-1:0] send_offset;
  logic [15:0] send_len;
  order_t send_order;
  logic [CfgSessions-1:0] send_room;
  logic raw_room;
  logic host_valid;
  job_req_t host_req;
  order_t host_order;
  logic host_take;
  logic host_res_valid;
  logic host_res_ok;
  logic host_res_window;
  logic raw_valid;
  job_req_t raw_req;
  order_t raw_order;
  logic raw_take;
  logic [CfgSessions-1:0] msg_started;
  logic [CfgSessions-1:0] msg_blocked;
  logic [CfgSessions-1:0] msg_window;
  logic [CfgSessions-1:0] msg_held;
  logic [CfgSessions-1:0] msg_due;
  logic [CfgSessions-1:0] fire_started;
  logic [CfgSessions-1:0] fire_held;
  logic tail_end_valid;
  sid_t tail_end_sid;
  logic [15:0] msg_com[CfgSessions];
  logic [CfgSessions-1:0] cut_seen;
  logic [CfgSessions-1:0] cut_new;
  logic [CfgSessions-1:0] msg_open;
  logic [15:0] msg_sent_bytes[CfgSessions];
  logic [15:0] msg_flush_bytes[CfgSessions];
  logic [CfgSessions-1:0] stopped;
  logic flush_req;
  sid_t flush_sid;
  logic flush_busy;
  logic flush_done_valid;
  done_t flush_done;
  logic flush_done_ready;

  // Fires
  logic [CfgSessions-1:0] fire_go;
  logic [CfgSessions-1:0] sess_tls;
  logic [CfgSessions-1:0] rec_slot;
  logic fire_valid;
  job_req_t fire_req;
  logic fire_take;
  logic prep_early_ok;
  prep_id_t prep_early_id;
  logic prep_pair_ok;
  logic prep_hit;
  logic prep_fire_may;
  sid_t prep_taken_sid;
  tmpl_t prep_taken_tmpl;
  tick_t prep_taken_tick;
  logic prep_spec_valid;
  prep_id_t prep_spec_id;
  logic ref_room;
  logic hit_ref_valid;
  refusal_t hit_ref;
  logic pool_ref_valid;
  refusal_t pool_ref;
  logic pool_ref_ready;
  logic c_ref_valid;
  refusal_t c_ref;
  logic c_ref_ready;
  logic [CfgSessions-1:0] fire_sessions;
  logic [CfgSessions-1:0] pool_sessions;

  // Frames in flight
  seq_t iss_nxt[CfgSessions];
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] nxt_carry[CfgSessions];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] iss_ip_id[CfgSessions];
  rec_t iss_rec[CfgSessions];
  ctr_ahead_t iss_ahead[CfgSessions];
  seq_t com_nxt[CfgSessions];
  rec_t com_rec[CfgSessions];
  logic [1:0] undecided[CfgSessions];
  logic [1:0] fires_ahead[CfgSessions];
  logic [CfgSessions-1:0] held_desc;
  logic c_ref_early;
  logic c_ref_early_pair;
  prep_id_t c_ref_early_id;
  logic [CfgSessions-1:0] lead_valid;
  flight_idx_t lead_idx[CfgSessions];
  logic [CfgSessions-1:0] flight_busy;
  logic [CfgSessions-1:0] pipe_busy;
  logic [CfgSessions-1:0] fire_staged;
  logic [CfgSessions-1:0] follow_q;
  logic [CfgSessions-1:0] pend;
  flight_t flight[FlightDepth];
  logic res_valid;
  flight_idx_t res_idx;
  logic res_abort;
  logic ctr_commit_valid;
  sid_t ctr_commit_sid;
  ctr_mask_t ctr_commit_mask;
  logic alloc_ok;
  flight_idx_t alloc_idx;
  logic alloc_valid;
  job_t alloc_job;
  logic alloc_checked;
  logic chk_valid;
  flight_idx_t chk_idx;
  logic chk_ok;
  logic chk_ok_alt;
  refuse_reason_e chk_reason;
  refuse_reason_e chk_reason_alt;
  logic out_valid;
  job_t out_job;
  flight_idx_t out_idx;

  // Results
  logic report_push;
  report_t report;
  logic [CountW-1:0] report_free;
  logic fdone_push;
  done_t fdone;
  logic [CountW-1:0] fdone_free;
  logic cmd_done_valid;
  done_t cmd_done;
  logic cmd_done_ready;
  logic hb_done_valid;
  done_t hb_done;
  logic hb_done_ready;
  logic hb_evt_valid;
  logic [1:0][EvtDataW-1:0] hb_evt_beats;
  logic hb_evt_ready;
  logic stat_fired;
  logic stat_refused;
  logic host_seg_committed;
  logic resend_committed;

  // Timer requests split by kind
  logic tmr_hb_valid;
  logic tmr_ack_valid;
  logic tmr_probe_valid;
  logic tmr_persist_valid;
  logic tmr_wnd_zero;

  // Frame progress, registered on entry
  mz_frame_done_if frame_q ();

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_q.pass_valid <= 1'b0;
      frame_q.valid <= 1'b0;
    end else begin
      frame_q.pass_valid <= frame_done.pass_valid;
      frame_q.valid <= frame_done.valid;
    end
    frame_q.pass_id <= frame_done.pass_id;
    frame_q.id <= frame_done.id;
    frame_q.kind <= frame_done.kind;
    frame_q.sid <= frame_done.sid;
    frame_q.committed <= frame_done.committed;
    frame_q.stale <= frame_done.stale;
    frame_q.seq <= frame_done.seq;
    frame_q.pay_len <= frame_done.pay_len;
    frame_q.pay_sum <= frame_done.pay_sum;
    frame_q.ctr_mask <= frame_done.ctr_mask;
    frame_q.time_first_beat <= frame_done.time_first_beat;
    frame_q.tod_bcd <= frame_done.tod_bcd;
  end

  // No table needs a sweep, so the unit is ready one cycle after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  assign tmr_req.ready = init_done;
  assign tmr_req.persist_hold = msg_blocked;
  assign tmr_hb_valid = tmr_req.valid && init_done && tmr_req.kind == TMR_HANDBACK;
  assign tmr_ack_valid = tmr_req.valid && init_done && tmr_req.kind == TMR_ACK_NOW;
  // A persist expiry probes a zero window and lets a segment into a small one
  assign tmr_wnd_zero = peer_wnd[tmr_req.sid[$clog2(CfgSessions)-1:0]] == '0;
  assign tmr_probe_valid = tmr_req.valid && init_done && (tmr_req.kind == TMR_KEEPALIVE ||
      (tmr_req.kind == TMR_PERSIST && tmr_wnd_zero));
  assign tmr_persist_valid = tmr_req.valid && init_done && tmr_req.kind == TMR_PERSIST &&
      !tmr_wnd_zero;

  mz_sess_table u_table (
      .clk(clk),
      .rst(rst),
      .inst_valid(inst_valid),
      .inst_sid(inst_sid),
      .inst_words(inst_words),
      .hdr_re(hdr_re),
      .hdr_raddr(hdr_raddr),
      .hdr_rdata(hdr_rdata),
      .state(state),
      .ackupd(ackupd),
      .cwnd_valid(tmr_req.cwnd_valid),
      .cwnd_sid(tmr_req.cwnd_sid),
      .cwnd_value(tmr_req.cwnd),
      .ring_edge_valid(ring_stat.edge_valid),
      .ring_edge_sid(ring_stat.edge_sid),
      .ring_edge_seq(ring_stat.edge_seq),
      .mode(mode),
      .mss(mss),
      .peer_wscale(peer_wscale),
      .snd_una(snd_una),
      .peer_wnd(peer_wnd),
      .rcv_nxt(rcv_nxt),
      .ts_recent(ts_recent),
      .wnd_edge(wnd_edge),
      .cwnd_edge(cwnd_edge),
      .ring_edge(ring_edge)
  );

  mz_sess_ctl u_ctl (
      .clk(clk),
      .rst(rst),
      .cmd(cmd),
      .timer_tick(cfg.timer_tick),
      .drain_limit(cfg.handback_drain_limit),
      .install_block(gen.install_block),
      .state(state),
      .sess_active(sess_active),
      .sess_live(sess_live),
      .gen(sess_gen),
      .inst_valid(inst_valid),
      .inst_sid(inst_sid),
      .inst_words(inst_words),
      .install(install),
      .key(key),
      .send_push(send_push),
      .send_raw(send_raw),
      .send_sid(send_sid),
      .send_tag(send_tag),
      .send_offset(send_offset),
      .send_len(send_len),
      .send_order(send_order),
      .send_room(send_room),
      .raw_room(raw_room),
      .tmr_hb_valid(tmr_hb_valid),
      .tmr_hb_sid(tmr_req.sid),
      .tmr_hb_reason(tmr_req.reason),
      .msg_started(msg_started),
      .msg_open(msg_open),
      .msg_sent_bytes(msg_sent_bytes),
      .flight_busy(flight_busy | pipe_busy),
      .ring_resp_valid(ring_stat.resp_valid),
      .ring_resp_sid(ring_stat.resp_sid),
      .ring_resp_low(ring_stat.resp_low),
      .ring_rd_busy(ring_stat.rd_busy),
      .com_nxt(com_nxt),
      .com_rec(com_rec),
      .mode(mode),
      .peer_wscale(peer_wscale),
      .snd_una(snd_una),
      .peer_wnd(peer_wnd),
      .rcv_nxt(rcv_nxt),
      .ts_recent(ts_recent),
      .flush_req(flush_req),
      .flush_sid(flush_sid),
      .flush_busy(flush_busy),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done(cmd_done),
      .cmd_done_ready(cmd_done_ready),
      .hb_done_valid(hb_done_valid),
      .hb_done(hb_done),
      .hb_done_ready(hb_done_ready),
      .hb_evt_valid(hb_evt_valid),
      .hb_evt_beats(hb_evt_beats),
      .hb_evt_ready(hb_evt_ready)
  );

  mz_sess_hsend u_hsend (
      .clk(clk),
      .rst(rst),
      .state(state),
      .mode(mode),
      .mss(mss),
      .peer_wnd(peer_wnd),
      .inst_valid(inst_valid),
      .inst_sid(inst_sid),
      .send_push(send_push),
      .send_raw(send_raw),
      .send_sid(send_sid),
      .send_tag(send_tag),
      .send_offset(send_offset),
      .send_len(send_len),
      .send_order(send_order),
      .send_room(send_room),
      .raw_room(raw_room),
      .wake_valid(ackupd.valid),
      .wake_sid(ackupd.sid),
      .wake2_valid(tmr_req.cwnd_valid),
      .wake2_sid(tmr_req.cwnd_sid),
      .wake3_valid(ring_stat.edge_valid),
      .wake3_sid(ring_stat.edge_sid),
      .hit_busy(hit.busy),
      .fire_busy(pool_sessions),
      .persist_valid(tmr_persist_valid),
      .persist_sid(tmr_req.sid),
      .host_valid(host_valid),
      .host_req(host_req),
      .host_order(host_order),
      .host_take(host_take),
      .host_res_valid(host_res_valid),
      .host_res_ok(host_res_ok),
      .host_res_window(host_res_window),
      .tail_end_valid(tail_end_valid),
      .tail_end_sid(tail_end_sid),
      .raw_valid(raw_valid),
      .raw_req(raw_req),
      .raw_order(raw_order),
      .raw_take(raw_take),
      .msg_started(msg_started),
      .msg_blocked(msg_blocked),
      .msg_window(msg_window),
      .msg_held(msg_held),
      .msg_due(msg_due),
      .msg_flush_bytes(msg_flush_bytes),
      .flush_req(flush_req),
      .flush_sid(flush_sid),
      .flush_busy(flush_busy),
      .flush_done_valid(flush_done_valid),
      .flush_done(flush_done),
      .flush_done_ready(flush_done_ready)
  );

  // Hold fires behind a message start offered without a hold as behind a started message
  assign fire_started = msg_started | msg_due;
  assign fire_held = msg_held | msg_due;

  // Present the fire pool with the active bit alone
  // The pool tests a session only for SESS_ACTIVE, so the other states may merge, and its
  // compare then reads one flop a session instead of the decoded state.
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      fire_state[s] = sess_active[s] ? SESS_ACTIVE : SESS_STOP;
    end
  end

  mz_sess_fire u_fire (
      .clk(clk),
      .rst(rst),
      .hit(hit),
      .wait_limit(cfg.fire_wait_limit),
      .state(fire_state),
      .gen(sess_gen),
      .msg_started(msg_started),
      .msg_window(msg_window),
      .msg_held(fire_held),
      .fire_go(fire_go),
      .pend(pend),
      .pipe_busy(pipe_busy),
      .lead_valid(lead_valid),
      .sess_tls(sess_tls),
      .rec_slot(rec_slot),
      .slot_ready(gh_rdy.ready_all),
      .rec_give(rec.give),
      .rec_give_sid(rec.give_sid),
      .rec_give_rec(rec.give_rec),
      .ks_built(gh_rdy.ks_built),
      .ks_built_sid(gh_rdy.ks_built_sid),
      .ks_built_slot(gh_rdy.ks_built_slot),
      .ks_built_rec(gh_rdy.ks_built_rec),
      .prep_early_ok(prep_early_ok),
      .prep_early_id(prep_early_id),
      .prep_pair_ok(prep_pair_ok),
      .prep_hit(prep_hit),
      .prep_fire_may(prep_fire_may),
      .prep_taken_sid(prep_taken_sid),
      .prep_taken_tmpl(prep_taken_tmpl),
      .prep_taken_tick(prep_taken_tick),
      .prep_spec_valid(prep_spec_valid),
      .prep_spec_id(prep_spec_id),
      .fire_valid(fire_valid),
      .fire_req(fire_req),
      .fire_take(fire_take),
      .refuse_room(ref_room && init_done),
      .hit_ref_valid(hit_ref_valid),
      .hit_ref(hit_ref),
      .pool_ref_valid(pool_ref_valid),
      .pool_ref(pool_ref),
      .pool_ref_ready(pool_ref_ready),
      .fire_sessions(fire_sessions),
      .pool_sessions(pool_sessions)
  );

  mz_sess_sched u_sched (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .ts_shift(cfg.ts_shift),
      .sess_active(sess_active),
      .sess_live(sess_live),
      .fire_valid(fire_valid),
      .fire_req(fire_req),
      .fire_take(fire_take),
      .fire_go(fire_go),
      .msg_started(fire_started),
      .resend(resend),
      .ctrl_ack_valid(tmr_ack_valid),
      .ctrl_ack_sid(tmr_req.sid),
      .ctrl_dup_valid(ackupd.valid && ackupd.out_of_order),
      .ctrl_dup_sid(ackupd.sid),
      .ctrl_probe_valid(tmr_probe_valid),
      .ctrl_probe_sid(tmr_req.sid),
      .host_valid(host_valid),
      .host_req(host_req),
      .host_order(host_order),
      .host_take(host_take),
      .copy_room(job.copy_room),
      .host_res_valid(host_res_valid),
      .host_res_ok(host_res_ok),
      .host_res_window(host_res_window),
      .tail_end_valid(tail_end_valid),
      .tail_end_sid(tail_end_sid),
      .raw_valid(raw_valid),
      .raw_req(raw_req),
      .raw_order(raw_order),
      .raw_take(raw_take),
      .hdr_re(hdr_re),
      .hdr_raddr(hdr_raddr),
      .hdr_rdata(hdr_rdata),
      .snd_una(snd_una),
      .rcv_nxt(rcv_nxt),
      .ts_recent(ts_recent),
      .wnd_edge(wnd_edge),
      .cwnd_edge(cwnd_edge),
      .ring_edge(ring_edge),
      .desc_avail(ring_stat.desc_avail),
      .held_desc(held_desc),
      .iss_nxt(iss_nxt),
      .nxt_carry(nxt_carry),
      .iss_ip_id(iss_ip_id),
      .iss_rec(iss_rec),
      .iss_ahead(iss_ahead),
      .undecided(undecided),
      .fires_ahead(fires_ahead),
      .lead_valid(lead_valid),
      .lead_idx(lead_idx),
      .pend(pend),
      .flight(flight),
      .end_valid(frame_q.valid),
      .end_idx(flight_idx_t'(frame_q.id)),
      .res_valid(res_valid),
      .res_idx(res_idx),
      .res_abort(res_abort),
      .ctr_commit_valid(ctr_commit_valid),
      .ctr_commit_sid(ctr_commit_sid),
      .ctr_commit_mask(ctr_commit_mask),
      .alloc_ok(alloc_ok),
      .alloc_idx(alloc_idx),
      .alloc_valid(alloc_valid),
      .alloc_job(alloc_job),
      .alloc_checked(alloc_checked),
      .chk_valid(chk_valid),
      .chk_idx(chk_idx),
      .chk_ok(chk_ok),
      .chk_ok_alt(chk_ok_alt),
      .chk_reason(chk_reason),
      .chk_reason_alt(chk_reason_alt),
      .c_ref_valid(c_ref_valid),
      .c_ref(c_ref),
      .c_ref_ready(c_ref_ready),
      .c_ref_early(c_ref_early),
      .c_ref_early_pair(c_ref_early_pair),
      .c_ref_early_id(c_ref_early_id),
      .pipe_busy(pipe_busy),
      .msg_held(msg_held),
      .port_free_in(job.port_free_in),
      .fire_staged(fire_staged),
      .out_valid(out_valid),
      .out_job(out_job),
      .out_idx(out_idx),
      .out_ready(job.ready)
  );

  mz_sess_commit u_commit (
      .clk(clk),
      .rst(rst),
      .inst_valid(inst_valid),
      .inst_sid(inst_sid),
      .inst_words(inst_words),
      .alloc_valid(alloc_valid),
      .alloc_job(alloc_job),
      .alloc_checked(alloc_checked),
      .alloc_ok(alloc_ok),
      .alloc_idx(alloc_idx),
      .report_free(report_free),
      .fdone_free(fdone_free),
      .chk_valid(chk_valid),
      .chk_idx(chk_idx),
      .chk_ok(chk_ok),
      .chk_ok_alt(chk_ok_alt),
      .chk_reason(chk_reason),
      .chk_reason_alt(chk_reason_alt),
      .frame_done(frame_q),
      .stopped(stopped),
      .msg_held(msg_held),
      .desc_avail(ring_stat.desc_avail),
      .desc_after_one(ring_stat.desc_after_one),
      .desc_after_two(ring_stat.desc_after_two),
      .go_valid(job.go_valid),
      .go_id(job.go_id),
      .go_ok(job.go_ok),
      .go_reason(job.go_reason),
      .iss_nxt(iss_nxt),
      .nxt_carry(nxt_carry),
      .iss_ip_id(iss_ip_id),
      .iss_rec(iss_rec),
      .iss_ahead(iss_ahead),
      .com_nxt(com_nxt),
      .com_rec(com_rec),
      .undecided(undecided),
      .fires_ahead(fires_ahead),
      .held_desc(held_desc),
      .lead_valid(lead_valid),
      .lead_idx(lead_idx),
      .flight_busy(flight_busy),
      .pend(pend),
      .flight(flight),
      .msg_com(msg_com),
      .cut_seen(cut_seen),
      .cut_new(cut_new),
      .res_valid(res_valid),
      .res_idx(res_idx),
      .res_abort(res_abort),
      .ctr_commit_valid(ctr_commit_valid),
      .ctr_commit_sid(ctr_commit_sid),
      .ctr_commit_mask(ctr_commit_mask),
      .report_push(report_push),
      .report(report),
      .fdone_push(fdone_push),
      .fdone(fdone),
      .ctr(ctr),
      .txcommit(txcommit),
      .host_seg_committed(host_seg_committed),
      .resend_committed(resend_committed)
  );

  // Refusals from the check stage go ahead of those from the pool
  assign c_ref_ready = ref_room;
  assign pool_ref_ready = ref_room && !c_ref_valid;

  mz_sess_evt u_evt (
      .clk(clk),
      .rst(rst),
      .report_push(report_push),
      .report(report),
      .report_free(report_free),
      .fdone_push(fdone_push),
      .fdone(fdone),
      .fdone_free(fdone_free),
      .ref0_push(hit_ref_valid),
      .ref0(hit_ref),
      .ref1_push(c_ref_valid ? ref_room : (pool_ref_valid && pool_ref_ready)),
      .ref1(c_ref_valid ? c_ref : pool_ref),
      .ref_room(ref_room),
      .hb_evt_valid(hb_evt_valid),
      .hb_evt_beats(hb_evt_beats),
      .hb_evt_ready(hb_evt_ready),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done(cmd_done),
      .cmd_done_ready(cmd_done_ready),
      .hb_done_valid(hb_done_valid),
      .hb_done(hb_done),
      .hb_done_ready(hb_done_ready),
      .flush_done_valid(flush_done_valid),
      .flush_done(flush_done),
      .flush_done_ready(flush_done_ready),
      .evt(evt),
      .done(done),
      .fire_rpt(fire_rpt),
      .stat_fired(stat_fired),
      .stat_refused(stat_refused)
  );

  // Bytes of a cut message as the frames ended. A message is open at handback
  // while its last segment has not been issued, or once a segment of the
  // session was dropped.
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      msg_open[s] = msg_started[s] || cut_seen[s];
      msg_sent_bytes[s] = msg_com[s];
      msg_flush_bytes[s] = cut_new[s] ? '0 : msg_com[s];
    end
  end

  // Stop mask for the frame builder
  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (rst) begin
        stopped[s] <= 1'b0;
      end else begin
        stopped[s] <= (state[s] == SESS_STOP);
      end
    end
  end

  assign job.stop = stopped;

  // Sessions with a fire waiting after its hit, for the frame builder's abort hold
  always_ff @(posedge clk) begin
    if (rst) begin
      follow_q <= '0;
    end else begin
      follow_q <= hit.busy | fire_sessions | fire_staged;
    end
  end

  assign job.follow = follow_q;

  // Job to the frame builder
  assign job.valid = out_valid;
  assign job.id = job_id_t'(out_idx);
  assign job.kind = out_job.kind;
  assign job.sid = out_job.sid;
  assign job.mode = out_job.hdr.mode;
  assign job.dst_mac = out_job.hdr.dst_mac;
  assign job.src_mac = out_job.hdr.src_mac;
  assign job.vlan_en = out_job.hdr.vlan_en;
  assign job.vlan_tci = out_job.hdr.vlan_tci;
  assign job.src_ip = out_job.hdr.src_ip;
  assign job.dst_ip = out_job.hdr.dst_ip;
  assign job.ip_ttl = out_job.hdr.ip_ttl;
  assign job.ip_tos = out_job.hdr.ip_tos;
  assign job.ip_id = out_job.ip_id;
  assign job.src_port = out_job.hdr.src_port;
  assign job.dst_port = out_job.hdr.dst_port;
  assign job.seq = out_job.seq;
  assign job.ack = out_job.ack;
  assign job.tcp_flags = out_job.tcp_flags;
  assign job.wnd = out_job.hdr.wnd;
  assign job.ts_en = out_job.hdr.ts_en;
  assign job.tsval = out_job.tsval;
  assign job.tsecr = out_job.tsecr;
  assign job.pay_len = out_job.pay_len;
  assign job.spec = out_job.spec;
  assign job.trg = out_job.trg;
  assign job.tmpl = out_job.tmpl;
  assign job.rec_seq = out_job.rec_seq;
  assign job.age = out_job.age;
  assign job.desc_wait = out_job.desc_wait;
  assign job.hbuf_offset = out_job.hbuf_offset;
  assign job.rtx_slot = out_job.rtx_slot;
  assign job.pay_sum = out_job.pay_sum;
  assign job.rec_off = out_job.rec_off;
  assign job.rec_len = out_job.rec_len;
  assign job.alt_valid = out_job.has_lead;
  assign job.alt_lead_id = job_id_t'(out_job.lead);
  assign job.alt_seq = out_job.alt_seq;
  assign job.alt_ip_id = out_job.alt_ip_id;
  assign job.alt_rec_seq = out_job.alt_rec_seq;

  // Prepare IDs of the fires
  mz_sess_prep u_prep (
      .clk(clk),
      .rst(rst),
      .early_ok(prep_early_ok),
      .early_id(prep_early_id),
      .pair_ok(prep_pair_ok),
      .hit_arrive(prep_hit),
      .fire_may(prep_fire_may),
      .hit_sid(hit.sid),
      .hit_tmpl(hit.tmpl),
      .hit_tick(hit.tick),
      .spec_valid(prep_spec_valid),
      .spec_id(prep_spec_id),
      .take(fire_take),
      .take_req(fire_req),
      .taken_sid(prep_taken_sid),
      .taken_tmpl(prep_taken_tmpl),
      .taken_tick(prep_taken_tick),
      .iss_rec(iss_rec),
      .iss_ahead(iss_ahead),
      .sess_tls(sess_tls),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_job(alloc_job),
      .refuse(c_ref_valid && c_ref_ready),
      .refuse_early(c_ref_early),
      .refuse_early_pair(c_ref_early_pair),
      .refuse_early_id(c_ref_early_id),
      .ctr_commit_valid(ctr_commit_valid),
      .ctr_commit_sid(ctr_commit_sid),
      .ctr_commit_mask(ctr_commit_mask),
      .ctr_valid(ctr.valid),
      .ctr_sid(ctr.sid),
      .ctr_inc_mask(ctr.inc_mask),
      .job_take(job.valid && job.ready && (out_job.kind == JOB_FIRE)),
      .job_idx(out_idx),
      .job_prep_id(job.prep_id),
      .job_prep_round(job.prep_round),
      .job_prep_alt_id(job.prep_alt_id),
      .job_prep_alt_round(job.prep_alt_round),
      .prep(prep)
  );

  // TLS sessions and the slot of the next record each one issues
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      sess_tls[s] = (mode[s] != MODE_TCP);
      rec_slot[s] = iss_rec[s][0];
    end
  end

  // Fires read every slot's readiness at once, so the single query is idle
  logic unused_rdy;
  assign gh_rdy.tmpl = '0;
  assign gh_rdy.slot = 1'b0;
  assign unused_rdy  = gh_rdy.ready;

  // The abort count is for the prepare requests, which do not wait on it yet
  logic unused_port_counts;
  assign unused_port_counts = ^job.abort_free_in;

  mz_sess_give u_give (
      .clk(clk),
      .rst(rst),
      .pass_valid(frame_done.pass_valid),
      .pass_idx(flight_idx_t'(frame_done.pass_id)),
      .flight(flight),
      .host_start(alloc_valid && alloc_job.kind == JOB_HOST_SEG && alloc_job.takes_rec),
      .host_start_sid(alloc_job.sid),
      .host_start_rec(alloc_job.rec_seq),
      .rec(rec)
  );

  // Statistics
  always_comb begin
    stat.inc = '0;
    stat.inc[int'(STAT_FIRES)] = stat_fired;
    stat.inc[int'(STAT_REFUSALS)] = stat_refused;
    stat.inc[int'(STAT_HOST_SEGS)] = host_seg_committed;
    stat.inc[int'(STAT_RESENDS)] = resend_committed;
  end
  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop   = 1'b0;
endmodule
