// Per-session ring state from the ring manager to the session table

interface mz_ring_stat_if;
  import mz_pkg::*;

  // A segment descriptor is free for each session
  logic [CfgSessions-1:0] desc_avail;
  // The same after one or two further pushes of the session
  logic [CfgSessions-1:0] desc_after_one;
  logic [CfgSessions-1:0] desc_after_two;
  // Low half of the end sequence number of each ring write burst as DDR
  // answers it, with OKAY or an error
  logic resp_valid;
  sid_t resp_sid;
  logic [15:0] resp_low;

  // Sessions with a resend read taken and not yet wholly returned by DDR
  logic [CfgSessions-1:0] rd_busy;

  // New ring edge of a session: one ring size past the first byte of its
  // oldest segment not wholly acknowledged. The edge stays put while a resend
  // read of the session is outstanding.
  logic edge_valid;
  sid_t edge_sid;
  seq_t edge_seq;

  modport src(
      output desc_avail,
      output desc_after_one,
      output desc_after_two,
      output resp_valid,
      output resp_sid,
      output resp_low,
      output rd_busy,
      output edge_valid,
      output edge_sid,
      output edge_seq
  );
  modport dst(
      input desc_avail,
      input desc_after_one,
      input desc_after_two,
      input resp_valid,
      input resp_sid,
      input resp_low,
      input rd_busy,
      input edge_valid,
      input edge_sid,
      input edge_seq
  );
endinterface
