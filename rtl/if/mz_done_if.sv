// Command completion from a unit to the event merger

interface mz_done_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  opcode_e opcode;
  status_e status;
  logic [63:0] detail;

  modport src(output valid, output tag, output opcode, output status, output detail, input ready);
  modport dst(input valid, input tag, input opcode, input status, input detail, output ready);
  modport mon(input valid, input tag, input opcode, input status, input detail, input ready);
endinterface
