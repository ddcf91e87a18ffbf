// Per-session ring state from the ring manager to the session table

interface mz_ring_stat_if;
  import mz_pkg::*;

  // A segment descriptor is free for each session
  logic [CfgSessions-1:0] desc_avail;
  // Highest sequence number whose ring write has been acknowledged by DDR
  logic wt_valid;
  sid_t wt_sid;
  seq_t wt_seq;

  // A resend read of each session is outstanding, from the slot taking the
  // request until its last line is back or the read is dropped. The session
  // table holds the ring edge still while it is set, so the ring space from the
  // older of snd_una and the read's first byte stays allocated.
  logic [CfgSessions-1:0] rd_hold;

  modport src(output desc_avail, output wt_valid, output wt_sid, output wt_seq, output rd_hold);
  modport dst(input desc_avail, input wt_valid, input wt_sid, input wt_seq, input rd_hold);
endinterface
