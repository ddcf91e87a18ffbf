// Timer and congestion requests to the session table

interface mz_tmr_req_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  sid_t sid;
  tmr_req_e kind;
  handback_reason_e reason;

  // Congestion window updates
  logic cwnd_valid;
  sid_t cwnd_sid;
  logic [31:0] cwnd;

  // Sessions whose next host segment was held back by its checks
  logic [CfgSessions-1:0] persist_hold;

  modport src(
      output valid,
      output sid,
      output kind,
      output reason,
      output cwnd_valid,
      output cwnd_sid,
      output cwnd,
      input ready,
      input persist_hold
  );
  modport dst(
      input valid,
      input sid,
      input kind,
      input reason,
      input cwnd_valid,
      input cwnd_sid,
      input cwnd,
      output ready,
      output persist_hold
  );
endinterface
