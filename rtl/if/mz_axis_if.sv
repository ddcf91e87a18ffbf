// AXI4-Stream channel

interface mz_axis_if #(
    parameter int unsigned DataW = 64,
    parameter int unsigned UserW = 1
);
  logic [DataW-1:0] tdata;
  logic [DataW/8-1:0] tkeep;
  logic tlast;
  logic [UserW-1:0] tuser;
  logic tvalid;
  logic tready;

  modport src(output tdata, output tkeep, output tlast, output tuser, output tvalid, input tready);
  modport dst(input tdata, input tkeep, input tlast, input tuser, input tvalid, output tready);
  modport mon(input tdata, input tkeep, input tlast, input tuser, input tvalid, input tready);
endinterface
