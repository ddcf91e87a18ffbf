// Fire admission checker

module mz_sess_fire_chk
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic hit_valid,
    input logic hit_ready,
    input logic skid_valid,
    input logic enter_room,
    input logic [TrgW-1:0] skid_trg
);
  // Keep a hit that could not enter until it does
  a_skid_catch :
  assert property (@(posedge clk) disable iff (rst) hit_valid && hit_ready && !enter_room |=>
      skid_valid)
  else $error("mz_sess: hit taken without room and not held");

  a_skid_hold :
  assert property (@(posedge clk) disable iff (rst) skid_valid && !enter_room |=> skid_valid)
  else $error("mz_sess: held hit dropped before it entered");

  a_skid_steady :
  assert property (@(posedge clk) disable iff (rst) skid_valid && !enter_room |=> $stable(skid_trg))
  else $error("mz_sess: held hit changed before it entered");

  a_skid_ready :
  assert property (@(posedge clk) disable iff (rst) skid_valid |-> !hit_ready)
  else $error("mz_sess: hit taken while one is held");
endmodule

bind mz_sess_fire mz_sess_fire_chk u_mz_sess_fire_chk (
    .clk(clk),
    .rst(rst),
    .hit_valid(hit.valid),
    .hit_ready(hit.ready),
    .skid_valid(skid_valid),
    .enter_room(enter_room),
    .skid_trg(skid_entry.trg)
);
