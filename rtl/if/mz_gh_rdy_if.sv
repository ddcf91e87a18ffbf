// Precompute slot readiness, asked by the session table before a fire

// ready is registered: it answers the tmpl and slot of the previous cycle.
// Slot s holds the record whose number has s as its lowest bit, and ready
// means it holds the record that the keystream buffer holds in that slot.
// ready_all gives the same for every slot at once, bit 2*tmpl+slot, so that
// a hit can be judged in the cycle it arrives.
interface mz_gh_rdy_if;
  import mz_pkg::*;

  tmpl_t tmpl;
  logic slot;
  logic ready;
  logic [2*CfgTemplates-1:0] ready_all;

  modport sess(output tmpl, output slot, input ready, input ready_all);
  modport ghash(input tmpl, input slot, output ready, output ready_all);
endinterface
