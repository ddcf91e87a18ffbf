// Session unit checker

module mz_sess_chk
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,
    input sess_state_e state[CfgSessions],
    input seq_t iss_nxt[CfgSessions],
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
    input logic [95:0] done_data
);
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

  for (genvar s = 0; s < CfgSessions; s++) begin : g_sess
    seq_t nxt;
    rec_t rec;
    logic moved_ok;

    assign nxt = com_nxt[s];
    assign rec = com_rec[s];
    assign moved_ok = (fd_valid && fd_committed) || (inst_valid && inst_sid == sid_t'(s));

    a_seq_whole_frames :
    assert property (@(posedge clk) disable iff (rst) !$stable(nxt) |-> $past(moved_ok))
    else $error("mz_sess: committed snd_nxt of session %0d moved without a whole frame", s);

    a_rec_whole_frames :
    assert property (@(posedge clk) disable iff (rst) !$stable(rec) |-> $past(moved_ok))
    else $error("mz_sess: committed record of session %0d moved without a whole frame", s);

    a_issued_ahead :
    assert property (@(posedge clk) disable iff (rst) state[s] != SESS_FREE |-> $signed(
        iss_nxt[s] - com_nxt[s]
    ) >= 0)
    else $error("mz_sess: issued snd_nxt of session %0d behind the committed one", s);
  end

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
endmodule

bind mz_sess mz_sess_chk u_mz_sess_chk (
    .clk(clk),
    .rst(rst),
    .state(state),
    .iss_nxt(iss_nxt),
    .com_nxt(com_nxt),
    .com_rec(com_rec),
    .inst_valid(inst_valid),
    .inst_sid(inst_sid),
    .fd_valid(frame_done.valid),
    .fd_committed(frame_done.committed),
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
    .done_data({done.tag, done.opcode, done.status, done.detail})
);
