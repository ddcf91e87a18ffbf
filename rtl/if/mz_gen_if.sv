// Install guard and arming stamp from the trigger unit

interface mz_gen_if;
  import mz_pkg::*;

  // Set where an install would reuse a generation that live entries still hold
  logic [CfgSessions-1:0] install_block;
  // Stamp the next ARM will take, shown in REG_STAMP_NEXT
  stamp_t stamp_next;

  modport src(output install_block, output stamp_next);
  modport dst(input install_block, input stamp_next);
endinterface
