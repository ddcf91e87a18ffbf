// Patched template payload for a fire, from the template unit to the frame builder

// A request names the prepare ID of the fire variant that the frame uses, and
// is taken only after the ID's latest preparation has been reported taken
// (prep_taken). req_ready is registered. Info is a one-cycle pulse for each
// taken request in order, once the ID's payload facts are in. The payload of
// up to two taken requests follows in order: it is valid from the cycle after
// its info pulse, or after the previous payload's last beat if that is later,
// and its beats follow back to back while data_ready is high. prep_taken
// pulses one cycle after a preparation was taken (mz_prep_if), and for a TLS
// variant its tag and sum come exactly mz_ghash_pkg::FixLatency cycles after
// that pulse.

interface mz_tpl_rd_if;
  import mz_pkg::*;

  // Request
  logic req_valid;
  logic req_ready;
  prep_id_t req_id;
  tmpl_t req_tmpl;
  sid_t req_sid;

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

  // Preparation taken, and whether it opened a GHASH correction
  logic prep_taken;
  prep_id_t prep_id;
  logic prep_tls;

  modport src(
      input req_valid,
      input req_id,
      input req_tmpl,
      input req_sid,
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
      output prep_taken,
      output prep_id,
      output prep_tls
  );
  modport dst(
      output req_valid,
      output req_id,
      output req_tmpl,
      output req_sid,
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
      input prep_taken,
      input prep_id,
      input prep_tls
  );
endinterface
