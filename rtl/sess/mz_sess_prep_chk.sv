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
    input logic job_alt_owned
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
  // latest round
  a_prep_owned :
  assert property (@(posedge clk) disable iff (rst)
      job_take |-> owned[job_id] && (!job_two || job_alt_owned))
  else $error("mz_sess_prep: job taken on an ID that was given away");

  a_prep_round :
  assert property (@(posedge clk) disable iff (rst) job_take |-> job_round == id_round)
  else $error("mz_sess_prep: job waits for a round its ID has passed");

  logic unused_alt;
  assign unused_alt = ^job_alt_id;
endmodule

bind mz_sess_prep mz_sess_prep_chk u_mz_sess_prep_chk (
    .clk(clk),
    .rst(rst),
    .owned(owned),
    .grab(grab),
    .free(free),
    .reserved(reserved),
    .spec_go(spec_go),
    .spec_pick(early_id),
    .prep_valid(prep.valid),
    .prep_ready(prep.ready),
    .prep_id(prep.id),
    .job_take(job_take),
    .job_id(flight_prep[job_idx].id),
    .job_round(flight_prep[job_idx].round),
    .id_round(round[flight_prep[job_idx].id]),
    .job_two(flight_prep[job_idx].two),
    .job_alt_id(flight_prep[job_idx].alt_id),
    .job_alt_owned(owned[flight_prep[job_idx].alt_id])
);
