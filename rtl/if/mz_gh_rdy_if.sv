// Precompute slot readiness, asked by the session table before a fire

// ready is registered: it answers the tmpl and slot of the previous cycle.
// Slot s holds the record whose number has s as its lowest bit, and ready
// means it holds the record that the keystream buffer holds in that slot.
// ready_all gives the same for every slot at once, bit 2*tmpl+slot, so that
// a hit can be judged in the cycle it arrives. ks_built pulses a cycle after
// the keystream buffer reports slot ks_built_slot of session ks_built_sid
// rebuilt with record ks_built_rec. The slot bits of that session are clear
// from the rewrite's start until the templates are built again, so the
// session table can trust ready_all for a given record once this has pulsed.
interface mz_gh_rdy_if;
  import mz_pkg::*;

  tmpl_t tmpl;
  logic slot;
  logic ready;
  logic [2*CfgTemplates-1:0] ready_all;
  logic ks_built;
  sid_t ks_built_sid;
  logic ks_built_slot;
  rec_t ks_built_rec;

  modport sess(
      output tmpl,
      output slot,
      input ready,
      input ready_all,
      input ks_built,
      input ks_built_sid,
      input ks_built_slot,
      input ks_built_rec
  );
  modport ghash(
      input tmpl,
      input slot,
      output ready,
      output ready_all,
      output ks_built,
      output ks_built_sid,
      output ks_built_slot,
      output ks_built_rec
  );
endinterface
