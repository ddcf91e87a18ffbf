// Register values from the host unit to the datapath

interface mz_cfg_if;
  import mz_pkg::*;

  logic ready;
  logic enable;
  logic kill_all;
  logic [CfgSessions-1:0] kill_sess;
  logic signed [31:0] tod_offset;
  logic [15:0] timer_tick;
  logic [31:0] rto_init;
  logic [31:0] rto_min;
  logic [31:0] rto_max;
  logic [7:0] retry_limit;
  logic [15:0] delack;
  logic [31:0] keepalive_idle;
  logic [31:0] keepalive_intvl;
  logic [7:0] keepalive_probes;
  logic [31:0] persist;
  logic [15:0] fire_wait_limit;
  logic [31:0] handback_drain_limit;
  logic [31:0] ts_shift;

  modport src(
      output ready,
      output enable,
      output kill_all,
      output kill_sess,
      output tod_offset,
      output timer_tick,
      output rto_init,
      output rto_min,
      output rto_max,
      output retry_limit,
      output delack,
      output keepalive_idle,
      output keepalive_intvl,
      output keepalive_probes,
      output persist,
      output fire_wait_limit,
      output handback_drain_limit,
      output ts_shift
  );
  modport dst(
      input ready,
      input enable,
      input kill_all,
      input kill_sess,
      input tod_offset,
      input timer_tick,
      input rto_init,
      input rto_min,
      input rto_max,
      input retry_limit,
      input delack,
      input keepalive_idle,
      input keepalive_intvl,
      input keepalive_probes,
      input persist,
      input fire_wait_limit,
      input handback_drain_limit,
      input ts_shift
  );
endinterface
