// Statistics increments and interrupt causes into the host unit

interface mz_stat_if;
  import mz_pkg::*;

  logic [StatCount-1:0] inc;
  logic ddr_error;
  logic rx_drop;

  modport src(output inc, output ddr_error, output rx_drop);
  modport dst(input inc, input ddr_error, input rx_drop);
endinterface
