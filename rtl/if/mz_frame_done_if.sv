// Frame progress from the frame builder: checksum beat passed, and frame end

interface mz_frame_done_if;
  import mz_pkg::*;

  // The frame passed its checksum beat and can no longer abort
  logic pass_valid;
  job_id_t pass_id;

  // The frame ended, whole or aborted, with its last beat accepted. After an
  // abort only id, kind, sid, seq and pay_len are meaningful.
  logic valid;
  job_id_t id;
  job_kind_e kind;
  sid_t sid;
  logic committed;
  // A fire dropped before its start because it waited past FIRE_WAIT_LIMIT
  logic stale;
  seq_t seq;
  logic [15:0] pay_len;
  logic [15:0] pay_sum;
  ctr_mask_t ctr_mask;
  ptp_t time_first_beat;
  logic [47:0] tod_bcd;

  modport src(
      output pass_valid,
      output pass_id,
      output valid,
      output id,
      output kind,
      output sid,
      output committed,
      output stale,
      output seq,
      output pay_len,
      output pay_sum,
      output ctr_mask,
      output time_first_beat,
      output tod_bcd
  );
  modport dst(
      input pass_valid,
      input pass_id,
      input valid,
      input id,
      input kind,
      input sid,
      input committed,
      input stale,
      input seq,
      input pay_len,
      input pay_sum,
      input ctr_mask,
      input time_first_beat,
      input tod_bcd
  );
endinterface
