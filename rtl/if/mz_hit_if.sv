// Ordered trigger hits to the session table

interface mz_hit_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  trg_t trg;
  tmpl_t tmpl;
  sid_t sid;
  gen_t gen;
  spec_e spec;
  ctr_mask_t ctr_mask;
  logic [TmplLenW-1:0] tmpl_len;
  tick_t tick;
  logic tick_first;
  logic tick_last;
  // Refusals decided in the trigger unit (rate, kill, session)
  logic refuse;
  refuse_reason_e reason;
  // Sessions with a hit from the select stage to the output register
  logic [CfgSessions-1:0] busy;

  modport src(
      output valid,
      output trg,
      output tmpl,
      output sid,
      output gen,
      output spec,
      output ctr_mask,
      output tmpl_len,
      output tick,
      output tick_first,
      output tick_last,
      output refuse,
      output reason,
      output busy,
      input ready
  );
  modport dst(
      input valid,
      input trg,
      input tmpl,
      input sid,
      input gen,
      input spec,
      input ctr_mask,
      input tmpl_len,
      input tick,
      input tick_first,
      input tick_last,
      input refuse,
      input reason,
      input busy,
      output ready
  );
  modport mon(
      input valid,
      input trg,
      input tmpl,
      input sid,
      input gen,
      input spec,
      input ctr_mask,
      input tmpl_len,
      input tick,
      input tick_first,
      input tick_last,
      input refuse,
      input reason,
      input busy,
      input ready
  );
endinterface
