// Install guard from the trigger unit to the session table

interface mz_gen_if;
  import mz_pkg::*;

  // Set where an install would reuse a generation that live entries still hold
  logic [CfgSessions-1:0] install_block;

  modport src(output install_block);
  modport dst(input install_block);
endinterface
