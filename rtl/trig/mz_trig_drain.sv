// CAM drain back into the buckets

module mz_trig_drain
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic idle,
    input logic [1:0] place_en,
    input loc_t [1:0] place_loc,
    input entry_t [1:0] place_entry,
    input logic [CfgCamEntries-1:0] cam_valid,
    input logic [Banks-1:0][CfgBankBuckets-1:0][CfgWays-1:0] free_ways,
    output logic [CamW-1:0] drain_ptr,
    output logic [CfgCamEntries-1:0] drain_hot,
    output logic [Banks-1:0][BucketW-1:0] drain_bucket,
    output logic drain_go
);
  logic [CfgCamEntries-1:0][Banks-1:0][BucketW-1:0] cam_bucket;
  logic [Banks-1:0][BucketW-1:0] drain_here;
  logic [CfgCamEntries-1:0] drain_next_hot;
  logic [Banks-1:0][BucketW-1:0] drain_ahead;
  logic drain_valid;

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

  // Look for a CAM entry that fits a bucket again. The pointer has a one-hot
  // copy, and the buckets of the entry it points at are held in a register,
  // loaded with those of the next entry as the pointer moves on. A place
  // commits two states before the scan resumes, so the register has reloaded.
  assign drain_next_hot = {drain_hot[CfgCamEntries-2:0], drain_hot[CfgCamEntries-1]};

  always_comb begin
    drain_here  = '0;
    drain_ahead = '0;
    drain_valid = 1'b0;
    for (int c = 0; c < CfgCamEntries; c++) begin
      drain_here  = drain_here | (drain_hot[c] ? cam_bucket[c] : '0);
      drain_ahead = drain_ahead | (drain_next_hot[c] ? cam_bucket[c] : '0);
      drain_valid = drain_valid | (drain_hot[c] && cam_valid[c]);
    end
    drain_go = drain_valid && ((free_ways[0][drain_bucket[0]] != '0) ||
        (free_ways[1][drain_bucket[1]] != '0));
  end

  always_ff @(posedge clk) begin
    drain_bucket <= (idle && !drain_go) ? drain_ahead : drain_here;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_ptr <= '0;
      drain_hot <= CfgCamEntries'(1);
    end else if (idle && !drain_go) begin
      drain_ptr <= (drain_ptr == CamW'(CfgCamEntries - 1)) ? '0 : drain_ptr + 1'b1;
      drain_hot <= drain_next_hot;
    end
  end
endmodule
