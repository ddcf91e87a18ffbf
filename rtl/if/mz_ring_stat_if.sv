// Per-session ring state from the ring manager to the session table

interface mz_ring_stat_if;
  import mz_pkg::*;

  // A segment descriptor is free for each session
  logic [CfgSessions-1:0] desc_avail;
  // Highest sequence number whose ring write has been acknowledged by DDR
  logic wt_valid;
  sid_t wt_sid;
  seq_t wt_seq;

  // New ring edge of a session: one ring size past the first byte of its
  // oldest segment not wholly acknowledged. The edge stays put while a resend
  // read of the session is outstanding.
  logic edge_valid;
  sid_t edge_sid;
  seq_t edge_seq;

  modport src(
      output desc_avail,
      output wt_valid,
      output wt_sid,
      output wt_seq,
      output edge_valid,
      output edge_sid,
      output edge_seq
  );
  modport dst(
      input desc_avail,
      input wt_valid,
      input wt_sid,
      input wt_seq,
      input edge_valid,
      input edge_sid,
      input edge_seq
  );
endinterface
