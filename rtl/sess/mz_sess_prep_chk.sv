// Prepare ID checker

module mz_sess_prep_chk
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [PrepIds-1:0] owned,
    input logic [PrepIds-1:0] grab,
    input logic [PrepIds-1:0] free,
    input logic [$clog2(PrepIds+1)-1:0] reserved,
    input logic spec_go,
    input prep_id_t spec_pick,
    input logic prep_valid,
    input logic prep_ready,
    input prep_id_t prep_id,
    input logic job_take,
    input prep_id_t job_id,
    input prep_round_t job_round,
    input prep_round_t id_round,
    input logic job_two,
    input prep_id_t job_alt_id,
    input logic job_alt_owned,
    input logic commit_q,
    input sid_t commit_sid_q,
    input ctr_mask_t commit_mask_q,
    input logic ctr_valid,
    input sid_t ctr_sid,
    input ctr_mask_t ctr_inc_mask,
    input logic take,
    input sid_t take_sid,
    input tmpl_t take_tmpl,
    input tick_t take_tick,
    input sid_t taken_sid,
    input tmpl_t taken_tmpl,
    input tick_t taken_tick
);
  // An ID is given only when free, and never to two fires
  for (genvar i = 0; i < PrepIds; i++) begin : g_id
    a_give_free :
    assert property (@(posedge clk) disable iff (rst) grab[i] |-> free[i])
    else $error("mz_sess_prep: ID %0d given while in use", i);
  end

  a_reserve_bound :
  assert property (@(posedge clk) disable iff (rst) reserved <= ($clog2(PrepIds + 1))'(PrepIds))
  else $error("mz_sess_prep: more IDs reserved than exist");

  // A hit's request is presented in the next cycle
  a_prep_spec_next :
  assert property (@(posedge clk) disable iff (rst) spec_go |=> prep_valid && (prep_id == $past(
      spec_pick
  )))
  else $error("mz_sess_prep: request of an entering hit not presented at once");

  // A presented request waits for the template unit
  a_prep_hold :
  assert property (@(posedge clk) disable iff (rst)
      prep_valid && !prep_ready |=> prep_valid && $stable(
      prep_id
  ))
  else $error("mz_sess_prep: request withdrawn before it was taken");

  // A job's IDs are still its own when the frame builder takes it, on their
  // latest round. Both may be given in the cycle of the take.
  a_prep_owned :
  assert property (@(posedge clk) disable iff (rst)
      job_take |-> owned[job_id] && (!job_two || job_alt_owned))
  else $error("mz_sess_prep: job taken on an ID that was given away");

  a_prep_round :
  assert property (@(posedge clk) disable iff (rst) job_take |-> job_round == id_round)
  else $error("mz_sess_prep: job waits for a round its ID has passed");

  // Requests are settled a cycle late, which only holds while the counter port
  // carries exactly the commit of the cycle before
  a_ctr_lag :
  assert property (@(posedge clk) disable iff (rst)
      ctr_valid == (commit_q && (commit_mask_q != '0)) &&
      (!ctr_valid || (ctr_sid == commit_sid_q && ctr_inc_mask == commit_mask_q)))
  else $error("mz_sess_prep: counter port does not follow the commit of the cycle before");

  // The pool gives a take's fields a cycle late from the taken entry
  a_taken_fields :
  assert property (@(posedge clk) disable iff (rst) $past(
      take
  ) |-> taken_sid == $past(
      take_sid
  ) && taken_tmpl == $past(
      take_tmpl
  ) && taken_tick == $past(
      take_tick
  ))
  else $error("mz_sess_prep: fields of the last take differ from the taken fire");

  logic unused_alt;
  assign unused_alt = ^job_alt_id;
endmodule

bind mz_sess_prep mz_sess_prep_chk u_mz_sess_prep_chk (
    .clk(clk),
    .rst(rst),
    .owned(owned | grab),
    .grab(grab),
    .free(free_raw),
    .reserved(reserved),
    .spec_go(spec_go),
    .spec_pick(spec_pick),
    .prep_valid(prep.valid),
    .prep_ready(prep.ready),
    .prep_id(prep.id),
    .job_take(job_take),
    .job_id(job_prep.id),
    .job_round(job_prep.round),
    .id_round(round[job_prep.id] + prep_round_t'(push[job_prep.id])),
    .job_two(job_prep.two),
    .job_alt_id(job_prep.alt_id),
    .job_alt_owned(owned[job_prep.alt_id] || grab[job_prep.alt_id]),
    .commit_q(commit_q),
    .commit_sid_q(commit_sid_q),
    .commit_mask_q(commit_mask_q),
    .ctr_valid(ctr_valid),
    .ctr_sid(ctr_sid),
    .ctr_inc_mask(ctr_inc_mask),
    .take(take),
    .take_sid(take_req.sid),
    .take_tmpl(take_req.tmpl),
    .take_tick(take_req.tick),
    .taken_sid(taken_sid),
    .taken_tmpl(taken_tmpl),
    .taken_tick(taken_tick)
);
