// Decoded command from the command queue to one unit

interface mz_cmd_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
  logic [3:0] nwords;

  modport src(output valid, output words, output nwords, input ready);
  modport dst(input valid, input words, input nwords, output ready);
  modport mon(input valid, input words, input nwords, input ready);
endinterface
