// Retransmit requests to the ring manager, and DDR errors back

interface mz_rtx_req_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  sid_t sid;
  seq_t seq;
  rtx_kind_e kind;

  logic err_valid;
  sid_t err_sid;

  modport src(
      output valid,
      output sid,
      output seq,
      output kind,
      input ready,
      input err_valid,
      input err_sid
  );
  modport dst(
      input valid,
      input sid,
      input seq,
      input kind,
      output ready,
      output err_valid,
      output err_sid
  );
endinterface
