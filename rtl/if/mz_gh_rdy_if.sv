// Precompute slot readiness, asked by the session table before a fire

// ready is registered: it answers the tmpl and slot of the previous cycle.
// Slot s holds the record whose number has s as its lowest bit, and ready
// means it holds the record that the keystream buffer holds in that slot.
interface mz_gh_rdy_if;
  import mz_pkg::*;

  tmpl_t tmpl;
  logic  slot;
  logic  ready;

  modport sess(output tmpl, output slot, input ready);
  modport ghash(input tmpl, input slot, output ready);
endinterface
