// Record gives to the cipher

module mz_sess_give
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    // Frame past its checksum beat, taken before its register
    input logic pass_valid,
    input flight_idx_t pass_idx,
    input flight_t flight[FlightDepth],

    // First segment of a TLS host message, as it is allocated
    input logic host_start,
    input sid_t host_start_sid,
    input rec_t host_start_rec,

    mz_rec_if.sess rec
);
  logic fire_give;
  logic host_give;
  sid_t host_give_sid;
  rec_t host_give_rec;

  // A fire gives its record once the frame can no longer abort. The rebuild in its
  // slot is held until the frame has read its payload, which can follow the pass at
  // once, so the pass is taken here before its register.
  assign fire_give = pass_valid && (flight[pass_idx].kind == JOB_FIRE) &&
      flight[pass_idx].takes_rec;

  // A host message gives its record unheld when its first segment is allocated, and
  // waits while a fire gives. Fire passes are a frame apart, so it waits one cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      host_give <= 1'b0;
    end else if (host_start) begin
      host_give <= 1'b1;
    end else if (!fire_give) begin
      host_give <= 1'b0;
    end
    if (host_start) begin
      host_give_sid <= host_start_sid;
      host_give_rec <= host_start_rec;
    end
  end

  // Drive the give
  always_ff @(posedge clk) begin
    if (rst) begin
      rec.give <= 1'b0;
    end else begin
      rec.give <= fire_give || host_give;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_give) begin
      rec.give_sid <= flight[pass_idx].sid;
      rec.give_rec <= flight[pass_idx].alt_used ? flight[pass_idx].alt_rec_seq :
          flight[pass_idx].rec_seq;
      rec.give_hold <= 1'b1;
    end else begin
      rec.give_sid  <= host_give_sid;
      rec.give_rec  <= host_give_rec;
      rec.give_hold <= 1'b0;
    end
  end
endmodule
