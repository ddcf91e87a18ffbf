// Record consumption and keystream release

// give pulses when record give_rec of a TLS session goes to a frame that can
// no longer abort, which starts the rebuild of record give_rec + 2 in the same
// slot. With give_hold (a fire) the rebuild is held until read_done pulses for
// the session, once the frame builder has read the frame's last payload byte.
interface mz_rec_if;
  import mz_pkg::*;

  logic give;
  sid_t give_sid;
  rec_t give_rec;
  logic give_hold;

  logic read_done;
  sid_t read_done_sid;

  modport sess(output give, output give_sid, output give_rec, output give_hold);
  modport txb(output read_done, output read_done_sid);
  modport dst(
      input give,
      input give_sid,
      input give_rec,
      input give_hold,
      input read_done,
      input read_done_sid
  );
endinterface
