// Facts of each accepted session segment, broadcast by the receive path

interface mz_ackupd_if;
  import mz_pkg::*;

  logic valid;
  sid_t sid;
  logic una_valid;
  seq_t snd_una;
  logic [31:0] peer_wnd;
  seq_t rcv_nxt;
  logic [31:0] ts_recent;
  logic dup_ack;
  // Duplicate ACKs in a row, saturating at 3
  logic [1:0] dup_count;
  // Timestamp option of the segment
  logic ts_present;
  logic [31:0] ts_ecr;
  logic rtt_valid;
  logic [31:0] rtt_sample;
  logic data_in_order;
  logic out_of_order;
  logic rst;
  logic fin;

  modport src(
      output valid,
      output sid,
      output una_valid,
      output snd_una,
      output peer_wnd,
      output rcv_nxt,
      output ts_recent,
      output dup_ack,
      output dup_count,
      output ts_present,
      output ts_ecr,
      output rtt_valid,
      output rtt_sample,
      output data_in_order,
      output out_of_order,
      output rst,
      output fin
  );
  modport dst(
      input valid,
      input sid,
      input una_valid,
      input snd_una,
      input peer_wnd,
      input rcv_nxt,
      input ts_recent,
      input dup_ack,
      input dup_count,
      input ts_present,
      input ts_ecr,
      input rtt_valid,
      input rtt_sample,
      input data_in_order,
      input out_of_order,
      input rst,
      input fin
  );
endinterface
