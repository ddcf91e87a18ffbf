// Trigger banks, overflow CAM and free-way bits

module mz_trig_table
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,

    // Row address load, then a read with data one cycle later
    input logic row_load,
    input logic [Banks-1:0][BucketW-1:0] row_next,
    input logic rd_en,
    output entry_t [BankCands-1:0] rd_entry,
    output logic [BankCands-1:0] rd_valid,

    // CAM contents, read in place
    output entry_t [CfgCamEntries-1:0] cam_entry,
    output logic   [CfgCamEntries-1:0] cam_valid,

    // Free ways of every bucket
    output logic [Banks-1:0][CfgBankBuckets-1:0][CfgWays-1:0] free_ways,

    // Reservation write-back of one tick
    input logic [BankCands-1:0] wb_en,
    input logic [Banks-1:0][BucketW-1:0] wb_bucket,
    input entry_t [BankCands-1:0] wb_entry,
    input logic [CfgCamEntries-1:0] cam_fires_en,
    input logic [CfgCamEntries-1:0][FiresW-1:0] cam_fires,

    // Update commits: two places and one vacated place per cycle
    input logic [1:0] place_en,
    input loc_t [1:0] place_loc,
    input entry_t [1:0] place_entry,
    input logic vacate_en,
    input loc_t vacate_loc
);
  localparam int unsigned EntryW = $bits(entry_t);

  // Bank ways, one RAM per way
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar w = 0; w < CfgWays; w++) begin : g_way
      localparam int unsigned Cand = b * CfgWays + w;

      logic we;
      logic [BucketW-1:0] waddr;
      (* keep *) logic [BucketW-1:0] read_row;
      entry_t wdata;
      logic [EntryW-1:0] rdata;
      logic [1:0] place_hit;
      (* keep *) loc_t [1:0] place_copy;

      // Give each way its own copy of the places, which hold still for
      // several cycles before they are written, because the place registers
      // of the update engine cannot drive the write address pins of every
      // way within the clock
      always_ff @(posedge clk) begin
        place_copy <= place_loc;
      end

      // Pick the writer of this way
      for (genvar p = 0; p < 2; p++) begin : g_place
        assign place_hit[p] = place_en[p] && !place_copy[p].cam && (place_copy[p].bank == 1'(b)) &&
            (place_copy[p].way == WayW'(w));
      end

      always_comb begin
        we = 1'b0;
        waddr = wb_bucket[b];
        wdata = wb_entry[Cand];
        if (wb_en[Cand]) begin
          we = 1'b1;
        end else if (place_hit[0]) begin
          we = 1'b1;
          waddr = place_copy[0].bucket;
          wdata = place_entry[0];
        end else if (place_hit[1]) begin
          we = 1'b1;
          waddr = place_copy[1].bucket;
          wdata = place_entry[1];
        end
      end

      // Give each way its own copy of the row address, because one register
      // cannot drive the address pins of every bank macro within the clock
      always_ff @(posedge clk) begin
        if (row_load) begin
          read_row <= row_next[b];
        end
      end

      mz_ram_1r1w #(
          .Depth(CfgBankBuckets),
          .Width(EntryW)
      ) u_ram (
          .clk(clk),
          .we(we),
          .waddr(waddr),
          .wdata(wdata),
          .re(rd_en),
          .raddr(read_row),
          .rdata(rdata)
      );

      assign rd_entry[Cand] = entry_t'(rdata);
    end
  end

  // Register the free ways of the rows a tick reads. The lookup of each way
  // has a row copy of its own, apart from the macro address copies.
  for (genvar b = 0; b < Banks; b++) begin : g_valid
    for (genvar w = 0; w < CfgWays; w++) begin : g_way
      (* keep *) logic [BucketW-1:0] free_row;
      logic valid_q;

      always_ff @(posedge clk) begin
        if (row_load) begin
          free_row <= row_next[b];
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= !free_ways[b][free_row][w];
        end
      end

      assign rd_valid[b*CfgWays+w] = valid_q;
    end
  end

  // Track free ways. A way whose last fire a tick reserved is free at once.
  always_ff @(posedge clk) begin
    if (rst) begin
      free_ways <= '1;
    end else begin
      for (int i = 0; i < BankCands; i++) begin
        if (wb_en[i] && wb_entry[i].fires == '0) begin
          free_ways[i/CfgWays][wb_bucket[i/CfgWays]][i%CfgWays] <= 1'b1;
        end
      end
      if (vacate_en && !vacate_loc.cam) begin
        free_ways[vacate_loc.bank][vacate_loc.bucket][vacate_loc.way] <= 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (place_en[p] && !place_loc[p].cam) begin
          free_ways[place_loc[p].bank][place_loc[p].bucket][place_loc[p].way] <= 1'b0;
        end
      end
    end
  end

  // Overflow CAM in flops
  always_ff @(posedge clk) begin
    if (rst) begin
      cam_valid <= '0;
    end else begin
      if (vacate_en && vacate_loc.cam) begin
        cam_valid[vacate_loc.cam_index] <= 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        if (place_en[p] && place_loc[p].cam) begin
          cam_valid[place_loc[p].cam_index] <= 1'b1;
        end
      end

      // A reservation of the same cycle lands on top of a place
      for (int c = 0; c < CfgCamEntries; c++) begin
        if (cam_fires_en[c] && cam_fires[c] == '0) begin
          cam_valid[c] <= 1'b0;
        end
      end
    end
  end

  // A tick after an update saw the placed entry, so its reservation of
  // the same cycle lands on top of the place
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (place_en[p] && place_loc[p].cam) begin
        cam_entry[place_loc[p].cam_index] <= place_entry[p];
      end
    end
    for (int c = 0; c < CfgCamEntries; c++) begin
      if (cam_fires_en[c]) begin
        cam_entry[c].fires <= cam_fires[c];
      end
    end
  end

endmodule
