// Committed frames, broadcast by the session table

interface mz_txcommit_if;
  import mz_pkg::*;

  logic valid;
  sid_t sid;
  job_kind_e kind;
  seq_t seq;
  logic [15:0] pay_len;
  logic [15:0] pay_sum;
  logic [7:0] tcp_flags;
  seq_t snd_nxt;
  logic [31:0] tsval;

  modport src(
      output valid,
      output sid,
      output kind,
      output seq,
      output pay_len,
      output pay_sum,
      output tcp_flags,
      output snd_nxt,
      output tsval
  );
  modport dst(
      input valid,
      input sid,
      input kind,
      input seq,
      input pay_len,
      input pay_sum,
      input tcp_flags,
      input snd_nxt,
      input tsval
  );
endinterface
