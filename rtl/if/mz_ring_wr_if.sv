// Payload copy of each sent segment into the ring writer

interface mz_ring_wr_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  logic first;
  sid_t sid;
  seq_t seq;
  logic [15:0] len;
  logic [MacDataW-1:0] data;
  logic [MacDataW/8-1:0] keep;
  logic last;
  // Room counts every beat accepted before the current cycle. room_bulk is
  // the free space less one maximum fire payload, and room_fire is set while
  // that reserve is whole. ready is low only while the beat FIFO is full, or
  // on a first beat while the segment head FIFO is full.
  logic [15:0] room_bulk;
  logic room_fire;

  modport src(
      output valid,
      output first,
      output sid,
      output seq,
      output len,
      output data,
      output keep,
      output last,
      input ready,
      input room_bulk,
      input room_fire
  );
  modport dst(
      input valid,
      input first,
      input sid,
      input seq,
      input len,
      input data,
      input keep,
      input last,
      output ready,
      output room_bulk,
      output room_fire
  );
endinterface
