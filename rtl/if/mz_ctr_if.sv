// Application counter commit from the session table to the template unit

interface mz_ctr_if;
  import mz_pkg::*;

  logic valid;
  sid_t sid;
  ctr_mask_t inc_mask;

  modport src(output valid, output sid, output inc_mask);
  modport dst(input valid, input sid, input inc_mask);
endinterface
