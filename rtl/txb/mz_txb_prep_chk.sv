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
    input job_id_t fix_id,
    input logic [1:0] slot_load,
    input logic [1:0] tag_take,
    input logic [1:0] tag_now,
    input logic tag_stale,
    input logic [PrepIds-1:0] prep_stale,
    input prep_id_t take_pid[2],
    input logic head,
    input logic head_tls,
    input logic gen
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

  // Mark the slots whose variant was given a stale tag, as it is taken with the
  // job or as it arrives
  logic [1:0] stale_in;
  logic [1:0] stale_kept;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      stale_in[i] = tag_take[i] && (tag_now[i] ? tag_stale : prep_stale[take_pid[i]]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stale_kept <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (slot_load[i]) begin
          stale_kept[i] <= stale_in[i];
        end else if (stale_in[i]) begin
          stale_kept[i] <= 1'b1;
        end
      end
    end
  end

  // A started TLS fire never has a stale tag. The session table takes a fire
  // only once its record slots are built and not marked stale, and neither
  // changes before the correction reads the slot: a slot is rebuilt only after
  // its record is given, which no frame but the fire's own does to a variant
  // that is used, and TMPL_LOAD, a disarm or a reinstall never meets a reserved
  // fire. The frame builder still leaves a stale tag's sum out, which ends such
  // a frame at its checksum beat, as a safety path.
  a_tag_fresh :
  assert property (@(posedge clk) disable iff (rst)
      gen && head_tls |-> !stale_kept[head] && !stale_in[head])
  else $error("mz_txb: TLS fire frame sent with a stale tag");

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
    .fix_id(tag.id),
    .slot_load(slot_load),
    .tag_take(tag_take),
    .tag_now(tag_now),
    .tag_stale(tag.stale),
    .prep_stale(prep_stale),
    .take_pid(take_pid),
    .head(head),
    .head_tls(tls_active),
    .gen(gen)
);
