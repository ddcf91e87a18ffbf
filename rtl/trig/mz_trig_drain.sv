// CAM drain back into the buckets

module mz_trig_drain
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic [1:0] place_en,
    input loc_t [1:0] place_loc,
    input entry_t [1:0] place_entry,
    input logic vacate_en,
    input logic vacate_bank,
    input logic [BucketW-1:0] vacate_bucket,
    input logic [Banks-1:0] freed_en,
    input logic [Banks-1:0][BucketW-1:0] freed_bucket,
    input logic [CfgCamEntries-1:0] cam_valid,
    input logic [Banks-1:0][CfgBankBuckets-1:0][CfgWays-1:0] free_ways,
    output logic [CamW-1:0] drain_ptr,
    output logic [CfgCamEntries-1:0] drain_hot,
    output logic [Banks-1:0][BucketW-1:0] drain_bucket,
    output logic drain_go
);
  logic [CfgCamEntries-1:0][Banks-1:0][BucketW-1:0] cam_bucket;
  logic [CfgCamEntries-1:0] can_move;
  logic [CfgCamEntries-1:0] pick_hot;
  logic [CamW-1:0] pick_index;
  logic [Banks-1:0][BucketW-1:0] pick_bucket;
  logic vacated;
  logic vacated_bank;
  logic [BucketW-1:0] vacated_bucket;
  logic drain_valid;
  logic fits;

  // Keep the two buckets of every CAM entry, hashed as it is placed
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (place_en[p] && place_loc[p].cam) begin
        for (int b = 0; b < Banks; b++) begin
          cam_bucket[place_loc[p].cam_index][b] <= bucket_of(1'(b), place_entry[p].instr);
        end
      end
    end
  end

  // Register a vacated bank way
  always_ff @(posedge clk) begin
    if (rst) begin
      vacated <= 1'b0;
    end else begin
      vacated <= vacate_en;
    end
    vacated_bank   <= vacate_bank;
    vacated_bucket <= vacate_bucket;
  end

  // Check the entry picked last cycle against the free ways of its buckets
  always_comb begin
    drain_valid = (drain_hot & cam_valid) != '0;
    fits = (free_ways[0][drain_bucket[0]] != '0) || (free_ways[1][drain_bucket[1]] != '0);
    drain_go = drain_valid && fits;
  end

  // Mark the entries that may fit again. A way that frees sets the mark of
  // every entry with that bucket, and a failed check clears it. A mark is
  // set no earlier than its free way shows, and a set wins over a clear of
  // the same cycle, so a check made on the old free ways never drops it.
  always_ff @(posedge clk) begin
    if (rst) begin
      can_move <= '0;
    end else begin
      for (int c = 0; c < CfgCamEntries; c++) begin
        if (drain_hot[c] && drain_valid && !fits) begin
          can_move[c] <= 1'b0;
        end
        for (int b = 0; b < Banks; b++) begin
          if (freed_en[b] && cam_bucket[c][b] == freed_bucket[b]) begin
            can_move[c] <= 1'b1;
          end
        end
        if (vacated && cam_bucket[c][vacated_bank] == vacated_bucket) begin
          can_move[c] <= 1'b1;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (place_en[p] && place_loc[p].cam) begin
          can_move[place_loc[p].cam_index] <= 1'b1;
        end
      end
    end
  end

  // Pick the lowest marked entry
  always_comb begin
    logic [CfgCamEntries-1:0] marked;
    marked = can_move & cam_valid;
    pick_hot = '0;
    pick_index = '0;
    for (int c = CfgCamEntries - 1; c >= 0; c--) begin
      if (marked[c]) begin
        pick_hot = '0;
        pick_hot[c] = 1'b1;
        pick_index = CamW'(c);
      end
    end
    pick_bucket = '0;
    for (int c = 0; c < CfgCamEntries; c++) begin
      pick_bucket = pick_bucket | (pick_hot[c] ? cam_bucket[c] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_hot <= '0;
    end else begin
      drain_hot <= pick_hot;
    end
    drain_ptr <= pick_index;
    drain_bucket <= pick_bucket;
  end
endmodule
