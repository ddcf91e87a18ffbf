// Received payload and non-session frames to the event merger

interface mz_rxevt_if;
  import mz_pkg::*;

  logic [EvtDataW-1:0] tdata;
  logic [EvtDataW/8-1:0] tkeep;
  logic tlast;
  logic tvalid;
  logic tready;
  // Free event FIFO beats outside the fire reserve
  logic [11:0] room_beats;

  modport src(
      output tdata,
      output tkeep,
      output tlast,
      output tvalid,
      input tready,
      input room_beats
  );
  modport dst(
      input tdata,
      input tkeep,
      input tlast,
      input tvalid,
      output tready,
      output room_beats
  );
  modport mon(input tdata, input tkeep, input tlast, input tvalid, input tready, input room_beats);
endinterface
