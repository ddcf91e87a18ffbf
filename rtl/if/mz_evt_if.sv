// One- or two-beat event from a unit to the event merger

interface mz_evt_if;
  import mz_pkg::*;

  logic valid;
  logic ready;
  logic [1:0][EvtDataW-1:0] beats;
  logic two_beats;
  // Fire events may use the merger's fire reserve
  logic fire;

  modport src(output valid, output beats, output two_beats, output fire, input ready);
  modport dst(input valid, input beats, input two_beats, input fire, output ready);
  modport mon(input valid, input beats, input two_beats, input fire, input ready);
endinterface
