// MAC transmit stream
interface mz_tb_axis_tx_if (
    input logic clk,
    input logic rst
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tuser;
  logic        tvalid;
  logic        tready;

  // Track frame boundaries
  logic        in_frame;
  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
    end else if (tvalid && tready) begin
      in_frame <= !tlast;
    end
  end

  // Keep a beat stable until it is taken
  property p_hold_beat;
    @(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tkeep
    ) && $stable(
        tlast
    ) && $stable(
        tuser
    );
  endproperty
  a_hold_beat :
  assert property (p_hold_beat)
  else $error("MAC TX beat changed or dropped before tready");

  // Never leave a gap inside a frame
  property p_no_gap;
    @(posedge clk) disable iff (rst) in_frame |-> tvalid;
  endproperty
  a_no_gap :
  assert property (p_no_gap)
  else $error("MAC TX tvalid dropped inside a frame");

  // Keep bytes contiguous from lane 0
  property p_keep_shape;
    @(posedge clk) disable iff (rst)
      tvalid |-> (tlast ? ((tkeep & (tkeep + 8'd1)) == 8'd0 && tkeep != 8'd0) : tkeep == 8'hff);
  endproperty
  a_keep_shape :
  assert property (p_keep_shape)
  else $error("MAC TX tkeep 0x%02x not contiguous", tkeep);
endinterface
