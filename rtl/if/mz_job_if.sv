// Frame jobs and speculation verdicts

interface mz_job_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  job_id_t id;
  job_kind_e kind;
  sid_t sid;
  mode_e mode;

  // Header fields
  logic [47:0] dst_mac;
  logic [47:0] src_mac;
  logic vlan_en;
  logic [15:0] vlan_tci;
  logic [31:0] src_ip;
  logic [31:0] dst_ip;
  logic [7:0] ip_ttl;
  logic [7:0] ip_tos;
  logic [15:0] ip_id;
  logic [15:0] src_port;
  logic [15:0] dst_port;
  seq_t seq;
  seq_t ack;
  logic [7:0] tcp_flags;
  logic [15:0] wnd;
  logic ts_en;
  logic [31:0] tsval;
  logic [31:0] tsecr;
  logic [15:0] pay_len;

  // Fire
  spec_e spec;
  trg_t trg;
  tmpl_t tmpl;
  rec_t rec_seq;

  // Cycles that a fire has waited since it joined its session's fire queue,
  // counted on in every cycle it is offered and saturating at 65,535
  logic [15:0] age;

  // A spec = none fire whose frame starts only after a passing verdict, which
  // is due whatever the outcome, and is dropped without a beat on a failing one
  logic desc_wait;

  // Host segment, raw frame and resend sources
  logic [HbufAddrW-1:0] hbuf_offset;
  logic [3:0] rtx_slot;
  logic [15:0] pay_sum;

  // TLS host segment: hbuf_offset is the message's first plaintext byte,
  // rec_off the segment's first byte within the record (0 is the first
  // header byte) and rec_len the message length without the content type
  logic [RecBytesW-1:0] rec_off;
  logic [RecBytesW-1:0] rec_len;

  // Prepare IDs of a fire's two variants, and the count of requests of each
  // ID that the frame waits for
  prep_id_t prep_id;
  prep_round_t prep_round;
  prep_id_t prep_alt_id;
  prep_round_t prep_alt_round;

  // Second variant of a job that follows a fire still before its checksum
  // beat: used in place of seq, ip_id, rec_seq and ctr_ahead when the frame
  // alt_lead_id ends aborted
  logic alt_valid;
  job_id_t alt_lead_id;
  seq_t alt_seq;
  logic [15:0] alt_ip_id;
  rec_t alt_rec_seq;

  // Verdict for a speculative frame, due before its checksum beat
  logic go_valid;
  job_id_t go_id;
  logic go_ok;
  refuse_reason_e go_reason;

  // Ring write room, in bytes, left for a new payload copy once every job taken
  // so far has written its own, and 0 while the next job would find no free slot;
  // registered
  logic [15:0] copy_room;

  // Sessions that stop at once. The frame builder drops their jobs that have
  // not started and reports each one as an aborted frame without a beat.
  logic [CfgSessions-1:0] stop;

  // Sessions with a fire waiting in the session unit, from its hit to the job
  // port. A fire of such a session that fails a check before its checksum beat
  // runs to that beat.
  logic [CfgSessions-1:0] follow;

  // Cycles from the present one until the port frees if the MAC takes every beat,
  // saturated at 31 and registered: with every taken frame sent whole, and with
  // the last undecided frame ending at its checksum beat
  logic [4:0] port_free_in;
  logic [4:0] abort_free_in;

  modport src(
      output valid,
      output id,
      output kind,
      output sid,
      output mode,
      output dst_mac,
      output src_mac,
      output vlan_en,
      output vlan_tci,
      output src_ip,
      output dst_ip,
      output ip_ttl,
      output ip_tos,
      output ip_id,
      output src_port,
      output dst_port,
      output seq,
      output ack,
      output tcp_flags,
      output wnd,
      output ts_en,
      output tsval,
      output tsecr,
      output pay_len,
      output spec,
      output trg,
      output tmpl,
      output rec_seq,
      output age,
      output desc_wait,
      output hbuf_offset,
      output rtx_slot,
      output pay_sum,
      output rec_off,
      output rec_len,
      output prep_id,
      output prep_round,
      output prep_alt_id,
      output prep_alt_round,
      output alt_valid,
      output alt_lead_id,
      output alt_seq,
      output alt_ip_id,
      output alt_rec_seq,
      output go_valid,
      output go_id,
      output go_ok,
      output go_reason,
      output stop,
      output follow,
      input ready,
      input copy_room,
      input port_free_in,
      input abort_free_in
  );
  modport dst(
      input valid,
      input id,
      input kind,
      input sid,
      input mode,
      input dst_mac,
      input src_mac,
      input vlan_en,
      input vlan_tci,
      input src_ip,
      input dst_ip,
      input ip_ttl,
      input ip_tos,
      input ip_id,
      input src_port,
      input dst_port,
      input seq,
      input ack,
      input tcp_flags,
      input wnd,
      input ts_en,
      input tsval,
      input tsecr,
      input pay_len,
      input spec,
      input trg,
      input tmpl,
      input rec_seq,
      input age,
      input desc_wait,
      input hbuf_offset,
      input rtx_slot,
      input pay_sum,
      input rec_off,
      input rec_len,
      input prep_id,
      input prep_round,
      input prep_alt_id,
      input prep_alt_round,
      input alt_valid,
      input alt_lead_id,
      input alt_seq,
      input alt_ip_id,
      input alt_rec_seq,
      input go_valid,
      input go_id,
      input go_ok,
      input go_reason,
      input stop,
      input follow,
      output ready,
      output copy_room,
      output port_free_in,
      output abort_free_in
  );
endinterface
