// Template binding to the trigger unit, and template use back

interface mz_bind_if;
  import mz_pkg::*;

  logic valid;
  tmpl_t tmpl;
  sid_t sid;
  ctr_mask_t ctr_mask;
  logic [TmplLenW-1:0] len;
  // Armed triggers plus reserved fires not yet reported, per template
  logic [CfgTemplates-1:0] tmpl_busy;

  modport src(output valid, output tmpl, output sid, output ctr_mask, output len, input tmpl_busy);
  modport dst(input valid, input tmpl, input sid, input ctr_mask, input len, output tmpl_busy);
endinterface
