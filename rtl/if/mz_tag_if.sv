// Tag and TCP payload sum of one fire variant, to the frame builder

// valid pulses exactly mz_ghash_pkg::FixLatency cycles after the patched
// blocks were taken, with no backpressure. gcm_tag is the tag, byte 0 in
// bits [7:0]. tcp_sum is the 16-bit ones'-complement sum of the whole TLS record
// (header, ciphertext, content type and tag) as TCP payload, the byte at an
// even payload offset being the high byte. stale is set when the precompute
// slot did not hold the requested record, and then tag and sum are void.
interface mz_tag_if;
  import mz_pkg::*;

  logic valid;
  job_id_t id;
  logic alt;
  logic [127:0] gcm_tag;
  logic [15:0] tcp_sum;
  logic stale;

  modport src(output valid, output id, output alt, output gcm_tag, output tcp_sum, output stale);
  modport dst(input valid, input id, input alt, input gcm_tag, input tcp_sum, input stale);
endinterface
