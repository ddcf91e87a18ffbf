// Session install and handback, broadcast by the session table

// On install, words carries the SESS_INSTALL command words as received and
// active is set. On handback, active is clear and only sid and gen matter.
interface mz_install_if;
  import mz_pkg::*;

  logic valid;
  sid_t sid;
  gen_t gen;
  logic active;
  logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
  // Sessions stopped and waiting for their HANDBACK event
  logic [CfgSessions-1:0] stop;

  modport src(output valid, output sid, output gen, output active, output words, output stop);
  modport dst(input valid, input sid, input gen, input active, input words, input stop);
endinterface
