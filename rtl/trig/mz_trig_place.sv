// Free way for a trigger entry

module mz_trig_place
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic [Banks-1:0][CfgWays-1:0] free_rows,
    input logic [Banks-1:0][BucketW-1:0] bucket,
    input logic exclude,
    input logic own_bank,
    input logic [BucketW-1:0] own_bucket,
    input logic [WayW-1:0] own_way,
    output logic found,
    output loc_t loc
);
  logic [Banks-1:0][CfgWays-1:0] free;
  logic [Banks-1:0][WayW:0] count;

  // Count the free ways of both buckets, the entry's own place counted free
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      free[b] = free_rows[b];
      if (exclude && own_bank == 1'(b) && own_bucket == bucket[b]) begin
        free[b][own_way] = 1'b1;
      end
      count[b] = '0;
      for (int w = 0; w < CfgWays; w++) begin
        count[b] = count[b] + (WayW + 1)'(free[b][w]);
      end
    end
  end

  // Take the less loaded bucket, bank 0 on a tie
  always_comb begin
    loc = '0;
    if (count[1] > count[0]) begin
      loc.bank = 1'b1;
      loc.bucket = bucket[1];
      loc.way = lowest_way(free[1]);
    end else begin
      loc.bucket = bucket[0];
      loc.way = lowest_way(free[0]);
    end
    found = (free[0] != '0) || (free[1] != '0);
  end

endmodule
