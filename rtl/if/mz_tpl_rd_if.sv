// Patched template payload for a fire, from the template unit to the frame builder

// req_ready is registered, and a request patches the time of day of the PTP
// time three cycles before it was taken. Info is a one-cycle pulse exactly six cycles after the request was taken, and the
// payload of up to two taken requests follows in order: it is valid from the
// cycle after its info pulse, or after the previous payload's last beat if
// that is later, and its beats follow back to back while data_ready is high. A request with
// req_tls also opens its GHASH correction, and fix_taken pulses with the
// request's ID one cycle after the request, so its tag and sum come exactly
// mz_ghash_pkg::FixLatency cycles after that pulse. The cycle after a TLS
// request is taken, req_ready is low.

interface mz_tpl_rd_if;
  import mz_pkg::*;

  // Request
  logic req_valid;
  logic req_ready;
  tmpl_t req_tmpl;
  sid_t req_sid;
  tick_t req_tick;
  ctr_ahead_t req_ctr_ahead;
  logic req_tls;
  rec_t req_rec;
  job_id_t req_id;
  logic req_alt;

  // Length, plaintext payload sum and counter use, ahead of the data
  logic info_valid;
  logic [TmplLenW-1:0] info_len;
  logic [15:0] info_sum;
  ctr_mask_t info_ctr_mask;
  logic [47:0] info_tod_bcd;

  // Patched plaintext, payload byte 0 in lane 0
  logic data_valid;
  logic data_ready;
  logic [MacDataW-1:0] data;
  logic [MacDataW/8-1:0] keep;
  logic last;

  // Drop what is left of the oldest taken request's payload (an aborted fire)
  logic data_flush;

  // Patched blocks of a TLS fire taken by the GHASH unit
  logic fix_taken;
  job_id_t fix_id;

  modport src(
      input req_valid,
      input req_tmpl,
      input req_sid,
      input req_tick,
      input req_ctr_ahead,
      input req_tls,
      input req_rec,
      input req_id,
      input req_alt,
      output req_ready,
      output info_valid,
      output info_len,
      output info_sum,
      output info_ctr_mask,
      output info_tod_bcd,
      output data_valid,
      output data,
      output keep,
      output last,
      input data_ready,
      input data_flush,
      output fix_taken,
      output fix_id
  );
  modport dst(
      output req_valid,
      output req_tmpl,
      output req_sid,
      output req_tick,
      output req_ctr_ahead,
      output req_tls,
      output req_rec,
      output req_id,
      output req_alt,
      input req_ready,
      input info_valid,
      input info_len,
      input info_sum,
      input info_ctr_mask,
      input info_tod_bcd,
      input data_valid,
      input data,
      input keep,
      input last,
      output data_ready,
      output data_flush,
      input fix_taken,
      input fix_id
  );
endinterface
