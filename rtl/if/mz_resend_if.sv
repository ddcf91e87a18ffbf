// Resend segments from the ring manager

interface mz_resend_if;
  import mz_pkg::*;

  // Segment ready to schedule
  logic rdy_valid;
  logic rdy_ready;
  sid_t rdy_sid;
  seq_t rdy_seq;
  logic [15:0] rdy_len;
  logic [15:0] rdy_sum;
  logic [3:0] rdy_slot;

  // Segment dropped by the scheduler for a stopped session
  logic drop_valid;
  logic [3:0] drop_slot;

  // Data of the slot being sent
  logic rd_start;
  logic [3:0] rd_slot;
  logic data_valid;
  logic data_ready;
  logic [MacDataW-1:0] data;
  logic [MacDataW/8-1:0] keep;
  logic last;
  logic dry;
  logic rd_done;

  modport src(
      output rdy_valid,
      output rdy_sid,
      output rdy_seq,
      output rdy_len,
      output rdy_sum,
      output rdy_slot,
      input rdy_ready,
      input drop_valid,
      input drop_slot,
      input rd_start,
      input rd_slot,
      output data_valid,
      output data,
      output keep,
      output last,
      output dry,
      input data_ready,
      input rd_done
  );
  modport sched(
      input rdy_valid,
      input rdy_sid,
      input rdy_seq,
      input rdy_len,
      input rdy_sum,
      input rdy_slot,
      output rdy_ready,
      output drop_valid,
      output drop_slot
  );
  modport reader(
      output rd_start,
      output rd_slot,
      input data_valid,
      input data,
      input keep,
      input last,
      input dry,
      output data_ready,
      output rd_done
  );
endinterface
