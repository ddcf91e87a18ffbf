// Session keys into the cipher, key ready and hash key back

// key, iv and rec are numbers as in the SESS_INSTALL words (an AES-128 key in
// key[127:0], byte 0 of the key in its top byte). h is E_K(0) as a number,
// byte 0 in h[127:120]. done pulses once for every accepted request, after
// the round keys are written and h is known.
interface mz_aes_key_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  sid_t sid;
  gen_t gen;
  mode_e mode;
  logic [255:0] key;
  logic [95:0] iv;
  rec_t rec;

  logic done;
  sid_t done_sid;
  logic [127:0] h;

  modport src(
      output valid,
      output sid,
      output gen,
      output mode,
      output key,
      output iv,
      output rec,
      input ready,
      input done,
      input done_sid,
      input h
  );
  modport dst(
      input valid,
      input sid,
      input gen,
      input mode,
      input key,
      input iv,
      input rec,
      output ready,
      output done,
      output done_sid,
      output h
  );
  modport mon(input done, input done_sid, input h);
endinterface
