// Keystream buffer read port and record status

// A request is taken in a cycle with req and gnt, and data follows with rsp
// exactly mz_aes_pkg::KsReadLatency cycles later. Record r of a session sits
// in slot r[0]. Block 0 is E_K(J0) and block k (1 to 17) the keystream of
// counter k + 1. Keystream bytes are in payload order, byte 0 in data[7:0].
// clear pulses when a slot starts to be rewritten, built when its blocks up to
// the one that the session's longest loaded template needs hold record
// built_rec. Later blocks are stale. A longer load extends both slots of the
// session: the blocks past the old last block are written for the record the
// slot holds, with fill and built but without clear. built comes with the
// fill of the last block written, so fill_block then names the last block
// that the slot holds. clear_rec is the record that the slot is being
// rewritten with. fill pulses with every block written into the buffer, with
// the record it belongs to, so that a reader can take a record as it is built.
interface mz_ks_rd_if;
  import mz_pkg::*;
  import mz_aes_pkg::*;

  logic req;
  logic gnt;
  sid_t sid;
  logic slot;
  ks_block_t block;

  logic rsp;
  block_t data;

  logic clear;
  sid_t clear_sid;
  logic clear_slot;
  rec_t clear_rec;

  logic built;
  sid_t built_sid;
  logic built_slot;
  rec_t built_rec;

  logic fill;
  sid_t fill_sid;
  logic fill_slot;
  ks_block_t fill_block;
  block_t fill_data;
  rec_t fill_rec;

  modport src(
      input req,
      input sid,
      input slot,
      input block,
      output gnt,
      output rsp,
      output data,
      output clear,
      output clear_sid,
      output clear_slot,
      output clear_rec,
      output built,
      output built_sid,
      output built_slot,
      output built_rec,
      output fill,
      output fill_sid,
      output fill_slot,
      output fill_block,
      output fill_data,
      output fill_rec
  );
  modport reader(
      output req,
      output sid,
      output slot,
      output block,
      input gnt,
      input rsp,
      input data,
      input clear,
      input clear_sid,
      input clear_slot,
      input clear_rec,
      input built,
      input built_sid,
      input built_slot,
      input built_rec,
      input fill,
      input fill_sid,
      input fill_slot,
      input fill_block,
      input fill_data,
      input fill_rec
  );
endinterface
