// Session generations to the trigger unit, and its install guard back

interface mz_gen_if;
  import mz_pkg::*;

  logic upd_valid;
  sid_t upd_sid;
  gen_t upd_gen;
  logic upd_active;
  // Set where an install would reuse a generation that live entries still hold
  logic [CfgSessions-1:0] install_block;

  modport src(output upd_valid, output upd_sid, output upd_gen, output upd_active, input install_block);
  modport dst(input upd_valid, input upd_sid, input upd_gen, input upd_active, output install_block);
endinterface
