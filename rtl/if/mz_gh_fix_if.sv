// Patched blocks of one fire variant, from the patch engine to the GHASH unit

// A correction is opened with id, alt, tmpl and rec, and its blocks follow
// exactly mz_ghash_pkg::FixBlockLead cycles after it was taken, so that the
// slot read overlaps the patching. blocks holds the patched plaintext of the
// template's patched body blocks in ascending block order, byte 0 of a block in
// bits [7:0]. Unused entries and bytes at or beyond the body length are
// ignored. alt marks the variant that is used when the frame ahead aborts.
interface mz_gh_fix_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  job_id_t id;
  logic alt;
  tmpl_t tmpl;
  rec_t rec;
  logic [MaxPatchedBlocks-1:0][127:0] blocks;

  modport src(
      output valid,
      output id,
      output alt,
      output tmpl,
      output rec,
      output blocks,
      input ready
  );
  modport dst(input valid, input id, input alt, input tmpl, input rec, input blocks, output ready);
endinterface
