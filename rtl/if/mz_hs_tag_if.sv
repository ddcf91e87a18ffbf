// Host-send GHASH: record blocks in, tag out

// The frame builder sends every GHASH input block of a record in order, the
// AAD block first and the length block last, with first on the AAD block and
// last on the length block. mask (E_K(J0)) is valid with last. Blocks of
// different sessions may interleave at any block. tag pulses once for every
// record after its last block, in the order of the last blocks, with no
// backpressure. No block is taken in the cycle before a tag, and no last
// block from a record's last block until its tag. Byte 0 of a block is in
// bits [7:0].
interface mz_hs_tag_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  sid_t sid;
  logic first;
  logic last;
  logic [127:0] data;
  logic [127:0] mask;

  logic tag_valid;
  sid_t tag_sid;
  logic [127:0] tag;

  modport src(
      output valid,
      output sid,
      output first,
      output last,
      output data,
      output mask,
      input ready,
      input tag_valid,
      input tag_sid,
      input tag
  );
  modport dst(
      input valid,
      input sid,
      input first,
      input last,
      input data,
      input mask,
      output ready,
      output tag_valid,
      output tag_sid,
      output tag
  );
endinterface
