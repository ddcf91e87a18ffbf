// Target place of an update

module mz_trig_target
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic idle,
    input logic check,
    input logic [InstrW-1:0] instr,
    input logic [Banks-1:0][BucketW-1:0] drain_bucket,
    input logic [Banks-1:0][CfgBankBuckets-1:0][CfgWays-1:0] free_ways,
    input logic exclude,
    input logic own_bank,
    input logic [BucketW-1:0] own_bucket,
    input logic [WayW-1:0] own_way,
    output logic [Banks-1:0][BucketW-1:0] bucket,
    output logic pick_found,
    output loc_t pick_loc
);
  logic place_found;
  loc_t place_pick;
  logic [Banks-1:0][BucketW-1:0] place_bucket;
  logic [Banks-1:0][CfgWays-1:0] place_free;

  assign bucket = place_bucket;

  // Hash the entry to place ahead of the decision: the command's instrument
  // as it is checked, or the drained entry's stored buckets while idle
  always_ff @(posedge clk) begin
    if (idle) begin
      place_bucket <= drain_bucket;
    end else if (check) begin
      for (int b = 0; b < Banks; b++) begin
        place_bucket[b] <= bucket_of(1'(b), instr);
      end
    end
  end

  // Look the free ways of both buckets up two cycles ahead of the decision.
  // No update commits between the row read and the decision.
  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      place_free[b] <= free_ways[b][place_bucket[b]];
    end
  end

  // Place for an ARM, a MODIFY that moves or a drain move
  mz_trig_place u_place (
      .free_rows(place_free),
      .bucket(place_bucket),
      .exclude(exclude),
      .own_bank(own_bank),
      .own_bucket(own_bucket),
      .own_way(own_way),
      .found(place_found),
      .loc(place_pick)
  );

  // Register the pick, which the decision reads a cycle later. Its inputs
  // hold from the row read on.
  always_ff @(posedge clk) begin
    pick_found <= place_found;
    pick_loc   <= place_pick;
  end
endmodule
