// Template loads and template rows for the GHASH precompute

// The cipher also watches the loads, to size the keystream rebuilds of each
// session to its longest template. load pulses once for every successful TMPL_LOAD, after the rows and the
// descriptor are written. blocks has bit b set when a patch field covers a
// byte of body block b (bytes 16b to 16b+15). A row read is taken in a cycle
// with row_req and row_gnt, and row_data follows exactly mz_ghash_pkg::RowLatency
// cycles later, body byte 64*row_index in row_data[7:0].
interface mz_gh_tmpl_if;
  import mz_pkg::*;

  logic load_valid;
  tmpl_t load_tmpl;
  sid_t load_sid;
  logic [TmplLenW-1:0] load_len;
  logic [MaxTmplBytes/16-1:0] load_blocks;

  logic row_req;
  logic row_gnt;
  tmpl_t row_tmpl;
  logic [1:0] row_index;
  logic [511:0] row_data;

  modport tmpl(
      output load_valid,
      output load_tmpl,
      output load_sid,
      output load_len,
      output load_blocks,
      input row_req,
      input row_tmpl,
      input row_index,
      output row_gnt,
      output row_data
  );
  modport ghash(
      input load_valid,
      input load_tmpl,
      input load_sid,
      input load_len,
      input load_blocks,
      output row_req,
      output row_tmpl,
      output row_index,
      input row_gnt,
      input row_data
  );
  modport aes(input load_valid, input load_sid, input load_len);
endinterface
