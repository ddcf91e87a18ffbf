// Fire preparations, from the session table to the template unit

// A request prepares the field values, payload facts and, with tls, the GHASH
// correction of one fire variant under its prepare ID. ready is registered.
// The template unit reports each taken request on mz_tpl_rd_if (prep_taken)
// one cycle later, and a later request of the same ID replaces the results
// of an earlier one.
interface mz_prep_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  prep_id_t id;
  sid_t sid;
  tmpl_t tmpl;
  tick_t tick;
  ctr_ahead_t ctr_ahead;
  logic tls;
  rec_t rec;
  logic alt;

  modport src(
      output valid,
      output id,
      output sid,
      output tmpl,
      output tick,
      output ctr_ahead,
      output tls,
      output rec,
      output alt,
      input ready
  );
  modport dst(
      input valid,
      input id,
      input sid,
      input tmpl,
      input tick,
      input ctr_ahead,
      input tls,
      input rec,
      input alt,
      output ready
  );
endinterface
