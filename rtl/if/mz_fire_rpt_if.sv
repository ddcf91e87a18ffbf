// A reserved fire has been reported as FIRED or REFUSED

interface mz_fire_rpt_if;
  import mz_pkg::*;

  logic  valid;
  trg_t  trg;
  tmpl_t tmpl;

  modport src(output valid, output trg, output tmpl);
  modport dst(input valid, input trg, input tmpl);
endinterface
