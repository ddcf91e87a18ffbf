// Host-send keystream jobs

// A job asks for blocks keystream blocks of record rec, from counter ctr on
// (ctr 1 gives E_K(J0), 2 the first payload block). The blocks come back in
// order on the data channel, byte 0 in data[7:0], last on the final one. A
// new job is taken once the previous one has been issued to the pipeline.
interface mz_ks_job_if;
  import mz_pkg::*;
  import mz_aes_pkg::*;

  logic valid;
  logic ready;
  sid_t sid;
  rec_t rec;
  logic [31:0] ctr;
  job_blocks_t blocks;

  logic data_valid;
  logic data_ready;
  block_t data;
  logic data_last;

  modport src(
      output valid,
      output sid,
      output rec,
      output ctr,
      output blocks,
      input ready,
      input data_valid,
      input data,
      input data_last,
      output data_ready
  );
  modport dst(
      input valid,
      input sid,
      input rec,
      input ctr,
      input blocks,
      output ready,
      output data_valid,
      output data,
      output data_last,
      input data_ready
  );
endinterface
