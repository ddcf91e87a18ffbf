// Reset, time and interrupt
interface mz_tb_ctl_if (
    input  logic        clk,
    output logic        rst,
    output logic [79:0] ptp_time,
    input  logic        irq
);
endinterface
