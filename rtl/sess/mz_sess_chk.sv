// Session unit checker

module mz_sess_chk
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,
    input sess_state_e state[CfgSessions],
    input logic [CfgSessions-1:0] sess_active,
    input logic [CfgSessions-1:0] sess_live,
    input logic [CfgSessions-1:0] fire_go,
    input logic [CfgSessions-1:0] fire_ok,
    input seq_t iss_nxt[CfgSessions],
    input logic [1:0] nxt_carry[CfgSessions],
    input seq_t com_nxt[CfgSessions],
    input rec_t com_rec[CfgSessions],
    input logic inst_valid,
    input sid_t inst_sid,
    input logic fd_valid,
    input logic fd_committed,
    input logic hit_valid,
    input logic hit_ready,
    input logic rpt_valid,
    input logic job_valid,
    input logic job_ready,
    input logic [255:0] job_data,
    input logic evt_valid,
    input logic evt_ready,
    input logic [2*EvtDataW:0] evt_data,
    input logic done_valid,
    input logic done_ready,
    input logic [95:0] done_data,

    // Committed frames, record use and ring room
    input logic commit_valid,
    input logic commit_data,
    input sid_t commit_sid,
    input seq_t commit_seq,
    input rec_t commit_rec,
    input mode_e mode[CfgSessions],
    input seq_t snd_una[CfgSessions],
    input logic [31:0] ring_size[CfgSessions],
    input logic pass_valid,
    input job_kind_e pass_kind,
    input sid_t pass_sid,
    input seq_t pass_seq,
    input logic [15:0] pass_pay_len,
    input logic job_seg,
    input sid_t job_sid,
    input seq_t job_seq,
    input seq_t job_alt_seq,
    input logic [15:0] job_pay_len,
    input logic job_alt_used,
    input logic job_tls_seg,
    input logic job_alt_valid,
    input rec_t job_rec_seq,
    input rec_t job_alt_rec_seq,
    input logic [RecBytesW-1:0] job_rec_off,
    input logic [RecBytesW-1:0] job_rec_len,
    input logic host_give_lost,
    input logic used_count_ok,

    // HANDBACK events and the frames still in flight
    input logic hb_valid,
    input sid_t hb_sid,
    input logic [CfgSessions-1:0] flight_busy,

    // Message starts against hits on their way, and the drain end
    input logic start_take,
    input logic start_held,
    input logic drain_hold,
    input sid_t drain_sid,
    input logic msg_start_held,
    input logic fire_past_due
);
  localparam int unsigned SessIdxW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;

  logic [31:0] hits_taken;
  logic [31:0] fires_reported;

  // Count hits taken and fires reported
  always_ff @(posedge clk) begin
    if (rst) begin
      hits_taken <= '0;
      fires_reported <= '0;
    end else begin
      hits_taken <= hits_taken + 32'(hit_valid && hit_ready);
      fires_reported <= fires_reported + 32'(rpt_valid);
    end
  end

  a_report_per_hit :
  assert property (@(posedge clk) disable iff (rst) fires_reported <= hits_taken)
  else $error("mz_sess: more fire reports than hits");

  // Keep last cycle's committed numbers and moves in registers here. Inside a
  // generate loop Verilator 5.052 gives every iteration the $past register
  // of the first one, so the loop below uses neither $past nor $stable.
  seq_t nxt_q[CfgSessions];
  rec_t rec_q[CfgSessions];
  logic [CfgSessions-1:0] moved_q;
  logic [CfgSessions-1:0] moved_late_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      nxt_q[s] <= com_nxt[s];
      rec_q[s] <= com_rec[s];
      moved_q[s] <= (fd_valid && fd_committed) || (inst_valid && inst_sid == sid_t'(s));
      moved_late_q[s] <= moved_q[s];
    end
  end

  for (genvar s = 0; s < CfgSessions; s++) begin : g_sess
    seq_t nxt;
    rec_t rec;
    seq_t iss_whole;

    assign nxt = com_nxt[s];
    assign rec = com_rec[s];
    assign iss_whole = iss_nxt[s] + ((nxt_carry[s] == 2'b01) ? 32'h0001_0000 :
                                     (nxt_carry[s] == 2'b11) ? 32'hffff_0000 : 32'h0);

    a_seq_whole_frames :
    assert property (@(posedge clk) disable iff (rst) nxt != nxt_q[s] |-> moved_q[s])
    else $error("mz_sess: committed snd_nxt of session %0d moved without a whole frame", s);

    // The record steps a cycle after its commit
    a_rec_whole_frames :
    assert property (@(posedge clk) disable iff (rst) rec != rec_q[s] |-> moved_q[s] ||
                     moved_late_q[s])
    else $error("mz_sess: committed record of session %0d moved without a whole frame", s);

    // State bits and the registered fire vector
    a_active_bit :
    assert property (@(posedge clk) disable iff (rst) sess_active[s] == (state[s] == SESS_ACTIVE))
    else $error("mz_sess: active bit of session %0d differs from its state", s);

    a_live_bit :
    assert property (@(posedge clk) disable iff (rst)
      sess_live[s] == (state[s] == SESS_ACTIVE || state[s] == SESS_DRAIN))
    else $error("mz_sess: live bit of session %0d differs from its state", s);

    a_fire_go_current :
    assert property (@(posedge clk) disable iff (rst) fire_go[s] |-> fire_ok[s])
    else $error("mz_sess: registered fire bit of session %0d set against the current facts", s);

    a_issued_ahead :
    assert property (@(posedge clk) disable iff (rst) state[s] != SESS_FREE |-> $signed(
        iss_whole - com_nxt[s]
    ) >= 0)
    else $error("mz_sess: issued snd_nxt of session %0d behind the committed one", s);

    // Every dropped frame has given its numbers back before the handback
    a_handback_after_drops :
    assert property (@(posedge clk) disable iff (rst)
      hb_valid && hb_sid == sid_t'(s) |-> !flight_busy[s] && iss_whole == com_nxt[s])
    else
      $error("mz_sess: HANDBACK of session %0d with frames in flight or issued numbers ahead", s);
  end

  // A committed data frame starts where the committed sequence space ends
  a_seq_contiguous :
  assert property (@(posedge clk) disable iff (rst)
    commit_valid && commit_data |-> commit_seq == com_nxt[commit_sid[SessIdxW-1:0]])
  else $error("mz_sess: committed frame of session %0d leaves a gap or overlaps", commit_sid);

  // A committed frame of a TLS session carries the next unused record
  a_rec_in_order :
  assert property (@(posedge clk) disable iff (rst)
    commit_valid && commit_data && mode[commit_sid[SessIdxW-1:0]] != MODE_TCP |->
      commit_rec == com_rec[commit_sid[SessIdxW-1:0]])
  else $error("mz_sess: record %0d of session %0d used out of order", commit_rec, commit_sid);

  // Payload bytes copied to the ring stay within one ring size of snd_una. The
  // distance is taken in sequence space, modulo 2^32.
  seq_t seg_seq;
  seq_t fire_span;
  seq_t seg_span;

  assign seg_seq   = job_alt_used ? job_alt_seq : job_seq;
  assign fire_span = pass_seq + seq_t'(pass_pay_len) - snd_una[pass_sid[SessIdxW-1:0]];
  assign seg_span  = seg_seq + seq_t'(job_pay_len) - snd_una[job_sid[SessIdxW-1:0]];

  a_ring_room_fire :
  assert property (@(posedge clk) disable iff (rst)
    pass_valid && pass_kind == JOB_FIRE |-> fire_span <= ring_size[pass_sid[SessIdxW-1:0]])
  else $error("mz_sess: fire payload passes the ring of session %0d", pass_sid);

  a_ring_room_segment :
  assert property (@(posedge clk) disable iff (rst)
    job_seg |-> seg_span <= ring_size[job_sid[SessIdxW-1:0]])
  else $error("mz_sess: host segment passes the ring of session %0d", job_sid);

  // Segments of a TLS record go in order, each within the record and on its record number
  logic [RecBytesW-1:0] rec_next[CfgSessions];
  rec_t rec_of_msg[CfgSessions];

  always_ff @(posedge clk) begin
    if (job_tls_seg) begin
      rec_next[job_sid[SessIdxW-1:0]] <= job_rec_off + RecBytesW'(job_pay_len);
      if (job_rec_off == '0) begin
        rec_of_msg[job_sid[SessIdxW-1:0]] <= job_rec_seq;
      end
    end
  end

  // A TLS segment is sealed once for both outcomes of the frame ahead, so its two
  // variants may differ only in the IP ID, which a resend ahead takes
  a_tls_seg_one_sealing :
  assert property (@(posedge clk) disable iff (rst)
    job_tls_seg && job_alt_valid |-> job_alt_seq == job_seq && job_alt_rec_seq == job_rec_seq)
  else
    $error(
        "mz_sess: variants of a TLS segment of session %0d differ in sequence or record", job_sid
    );

  a_tls_seg_within :
  assert property (@(posedge clk) disable iff (rst)
    job_tls_seg |-> 17'(job_rec_off) + 17'(job_pay_len) <= 17'(job_rec_len) + 17'(TlsOverhead))
  else $error("mz_sess: TLS segment of session %0d runs past its record", job_sid);

  a_tls_seg_order :
  assert property (@(posedge clk) disable iff (rst)
    job_tls_seg && job_rec_off != '0 |->
      job_rec_off == rec_next[job_sid[SessIdxW-1:0]] &&
      job_rec_seq == rec_of_msg[job_sid[SessIdxW-1:0]])
  else $error("mz_sess: TLS segment of session %0d out of order in its record", job_sid);

  // A message start is never taken while it waits for its confirmation or a hit of
  // its session holds it
  a_start_confirmed :
  assert property (@(posedge clk) disable iff (rst) start_take |-> !start_held)
  else $error("mz_sess: message start taken before its confirmation");

  // No fire passes a message start that was offered without a hold
  a_fire_behind_due :
  assert property (@(posedge clk) disable iff (rst) !fire_past_due)
  else $error("mz_sess: fire taken ahead of a message start offered without a hold");

  // A drain that met a started message holds until the peer has every byte or
  // the limit passes
  logic drain_held;
  sid_t drain_held_sid;

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_held <= 1'b0;
    end else begin
      drain_held <= drain_hold;
    end
    drain_held_sid <= drain_sid;
  end

  a_drain_waits_for_ack :
  assert property (@(posedge clk) disable iff (rst)
      drain_held |-> state[SessIdxW'(drain_held_sid)] == SESS_DRAIN)
  else
    $error("mz_sess: drain of session %0d ended before the peer acknowledged it", drain_held_sid);

  a_host_give_kept :
  assert property (@(posedge clk) disable iff (rst) !host_give_lost)
  else $error("mz_sess: record give of a host message overwritten before it went out");

  a_used_count :
  assert property (@(posedge clk) disable iff (rst) used_count_ok)
  else $error("mz_sess: count of frames in flight differs from the entries in use");

  mz_hs_chk #(
      .Width(256),
      .Name ("mz_sess job")
  ) u_job_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(job_valid),
      .ready(job_ready),
      .data (job_data)
  );

  mz_hs_chk #(
      .Width(2 * EvtDataW + 1),
      .Name ("mz_sess evt")
  ) u_evt_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(evt_valid),
      .ready(evt_ready),
      .data (evt_data)
  );

  mz_hs_chk #(
      .Width(96),
      .Name ("mz_sess done")
  ) u_done_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(done_valid),
      .ready(done_ready),
      .data (done_data)
  );

  // Sample the installed session, whose mode is written one edge after the install
  logic  inst_q;
  sid_t  inst_sid_q;
  mode_e inst_mode;

  always_ff @(posedge clk) begin
    if (rst) begin
      inst_q <= 1'b0;
    end else begin
      inst_q <= inst_valid;
    end
    inst_sid_q <= inst_sid;
  end

  assign inst_mode = mode[inst_sid_q[SessIdxW-1:0]];

  // Every session mode installed
  c_install_tcp :
  cover property (@(posedge clk) disable iff (rst) inst_q && inst_mode == MODE_TCP);
  c_install_aes128 :
  cover property (@(posedge clk) disable iff (rst) inst_q && inst_mode == MODE_AES128);
  c_install_aes256 :
  cover property (@(posedge clk) disable iff (rst) inst_q && inst_mode == MODE_AES256);

  // Every session mode fired, seen at its FIRED event
  evt_fired_b0_t fired;
  logic fired_evt;
  mode_e fired_mode;

  assign fired = evt_fired_b0_t'(evt_data[EvtDataW-1:0]);
  assign fired_evt = evt_valid && evt_ready && fired.etype == EVT_FIRED;
  assign fired_mode = mode[fired.sid[SessIdxW-1:0]];

  logic unused_fired;
  assign unused_fired = ^fired;

  c_fire_tcp :
  cover property (@(posedge clk) disable iff (rst) fired_evt && fired_mode == MODE_TCP);
  c_fire_aes128 :
  cover property (@(posedge clk) disable iff (rst) fired_evt && fired_mode == MODE_AES128);
  c_fire_aes256 :
  cover property (@(posedge clk) disable iff (rst) fired_evt && fired_mode == MODE_AES256);

  // A host message start held back for a hit queued on its session
  c_msg_start_held :
  cover property (@(posedge clk) disable iff (rst) msg_start_held);
endmodule

bind mz_sess mz_sess_chk u_mz_sess_chk (
    .clk(clk),
    .rst(rst),
    .state(state),
    .sess_active(sess_active),
    .sess_live(sess_live),
    .fire_go(fire_go),
    .fire_ok(u_sched.fire_ok),
    .iss_nxt(iss_nxt),
    .nxt_carry(nxt_carry),
    .com_nxt(com_nxt),
    .com_rec(com_rec),
    .inst_valid(inst_valid),
    .inst_sid(inst_sid),
    .fd_valid(frame_q.valid),
    .fd_committed(frame_q.committed),
    .hit_valid(hit.valid),
    .hit_ready(hit.ready),
    .rpt_valid(fire_rpt.valid),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_data({
      job.id,
      job.kind,
      job.sid,
      job.seq,
      job.ack,
      job.ip_id,
      job.pay_len,
      job.tcp_flags,
      job.trg,
      job.tmpl,
      job.alt_valid,
      job.alt_seq,
      job.alt_ip_id,
      job.tsval,
      job.hbuf_offset,
      job.rtx_slot,
      17'(0)
    }),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt_data({evt.two_beats, evt.beats}),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done_data({done.tag, done.opcode, done.status, done.detail}),
    .commit_valid(u_commit.done_commit),
    .commit_data(u_commit.done_data),
    .commit_sid(u_commit.done_entry.sid),
    .commit_seq(frame_q.seq),
    .commit_rec(u_commit.done_rec),
    .mode(mode),
    .snd_una(snd_una),
    .ring_size(u_table.ring_size),
    .pass_valid(frame_q.pass_valid && !frame_q.valid &&
                u_commit.used[flight_idx_t'(frame_q.pass_id)] &&
                flight[flight_idx_t'(frame_q.pass_id)].undecided),
    .pass_kind(flight[flight_idx_t'(frame_q.pass_id)].kind),
    .pass_sid(flight[flight_idx_t'(frame_q.pass_id)].sid),
    .pass_seq(flight[flight_idx_t'(frame_q.pass_id)].alt_used ?
              flight[flight_idx_t'(frame_q.pass_id)].alt_seq :
              flight[flight_idx_t'(frame_q.pass_id)].seq),
    .pass_pay_len(flight[flight_idx_t'(frame_q.pass_id)].pay_len),
    .job_seg(job.valid && job.ready && job.kind == JOB_HOST_SEG),
    .job_sid(job.sid),
    .job_seq(job.seq),
    .job_alt_seq(job.alt_seq),
    .job_pay_len(job.pay_len),
    .job_alt_used(job.alt_valid && flight[flight_idx_t'(job.id)].alt_used),
    .job_tls_seg(job.valid && job.ready && job.kind == JOB_HOST_SEG && job.mode != MODE_TCP),
    .job_alt_valid(job.alt_valid),
    .job_rec_seq(job.rec_seq),
    .job_alt_rec_seq(job.alt_rec_seq),
    .job_rec_off(job.rec_off),
    .job_rec_len(job.rec_len),
    .host_give_lost(u_give.host_give && u_give.fire_give && u_give.host_start),
    .used_count_ok(32'(u_commit.used_count) == 32'($countones(u_commit.used))),
    .hb_valid(hb_evt_valid),
    .hb_sid(u_ctl.hb_sid),
    .flight_busy(flight_busy),
    .start_take(u_hsend.host_take && u_hsend.host_req.msg_start),
    .start_held(u_hsend.start_hold || u_hsend.confirm_wait != '0),
    .drain_hold(u_ctl.state[u_ctl.sweep] == SESS_DRAIN && u_ctl.drain_msg[u_ctl.sweep] &&
                !u_ctl.all_acked[u_ctl.sweep] &&
                $signed(
        u_ctl.tick_count - u_ctl.deadline[u_ctl.sweep]
    ) < 0 && !(u_ctl.timer_hb_valid && u_ctl.timer_hb_hot[u_ctl.sweep])),
    .drain_sid(sid_t'(u_ctl.sweep)),
    .msg_start_held(u_hsend.host_offer && u_hsend.start_block && u_hsend.start_hold &&
                    u_hsend.confirm_wait == '0),
    .fire_past_due(fire_take && msg_due[fire_req.sid])
);
