// Frame builder checker of the prepare IDs

module mz_txb_prep_chk
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic tpl_req,
    input logic job_prepared,
    input logic prep_taken,
    input prep_id_t prep_id,
    input logic [1:0] waiting,
    input prep_id_t slot_pid[2],
    input logic fix_valid,
    input job_id_t fix_id
);
  // The payload is asked for only on a preparation the frame builder has seen
  a_req_prepared :
  assert property (@(posedge clk) disable iff (rst) tpl_req |-> job_prepared)
  else $error("mz_txb: payload requested before its preparation was taken");

  // An ID is not prepared again while a frame still waits for its tag
  for (genvar i = 0; i < 2; i++) begin : g_slot
    a_tag_kept :
    assert property (@(posedge clk) disable iff (rst)
        waiting[i] |-> !(prep_taken && (prep_id == slot_pid[i])))
    else $error("mz_txb: ID of a frame waiting for its tag prepared again");
  end

  // Corrections name prepare IDs
  a_fix_id :
  assert property (@(posedge clk) disable iff (rst) fix_valid |-> (fix_id < job_id_t'(PrepIds)))
  else $error("mz_txb: GHASH correction with an ID beyond the prepare buffers");
endmodule

bind mz_txb_ctl mz_txb_prep_chk u_mz_txb_prep_chk (
    .clk(clk),
    .rst(rst),
    .tpl_req(tpl_rd.req_valid && tpl_rd.req_ready),
    .job_prepared(job_prepared),
    .prep_taken(tpl_rd.prep_taken),
    .prep_id(tpl_rd.prep_id),
    .waiting(occ & tls_q & ~tag_got),
    .slot_pid(pid_q),
    .fix_valid(tag.valid),
    .fix_id(tag.id)
);
