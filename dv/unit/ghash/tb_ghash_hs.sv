// Host-send GHASH testbench

module tb_ghash_hs;
  import mz_pkg::*;
  import mz_ghash_pkg::*;

  localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;
  localparam int unsigned Lanes = 8;
  localparam longint WatchdogCycles = 20000;

  // Finishing a record takes the 8 final products on the one multiplier
  // lane, the cycle before the tag and a last block that waits for it. At 67
  // blocks a record, that is 67 of every 77 cycles.
  localparam int unsigned FinishLimit = 10;

  // Floor from the host-send line rate target. A 1,024-byte TLS message is
  // one record of 1,025 plaintext bytes, so it hashes 65 ciphertext blocks,
  // the AAD block and the length block, 67 in all. Its shortest frame is
  // 1,100 bytes (14 Ethernet, 20 IPv4, 20 TCP, 1,046 payload), which with 20
  // bytes of preamble and gap takes 1,120 * 8 / 25 Gb/s * 575 MHz = 206
  // cycles on the line. 67 blocks in 206 cycles is 32.5, so the unit must take
  // at least 33 blocks in every 100 cycles offered.
  localparam int unsigned RateLimit = 33;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cyc = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cyc <= cyc + 1;

  mz_hs_tag_if hs ();

  // Unit under test on the shared multiplier lanes
  logic pow_we;
  logic [SessW+HsChainW-1:0] pow_waddr;
  gblock_t pow_wdata;
  logic hs_req;
  logic hs_gnt;
  gblock_t hs_a;
  gblock_t hs_b;
  logic [1:0] fix_req;
  gblock_t [1:0] fix_a;
  gblock_t [1:0] fix_b;
  logic [MulLanes-1:0] res_valid;
  gblock_t [MulLanes-1:0] res_p;
  mul_tag_t [MulLanes-1:0] res_tag;

  mz_ghash_hs u_dut (
      .clk(clk),
      .rst(rst),
      .hs(hs),
      .pow_we(pow_we),
      .pow_waddr(pow_waddr),
      .pow_wdata(pow_wdata),
      .mul_req(hs_req),
      .mul_gnt(hs_gnt),
      .mul_a(hs_a),
      .mul_b(hs_b),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag)
  );

  // Fire corrections take both lanes at random in the busy phase
  int fix_pct = 0;

  mz_ghash_arb u_arb (
      .clk(clk),
      .rst(rst),
      .fix_req(fix_req),
      .fix_a(fix_a),
      .fix_b(fix_b),
      .fix_ctx('0),
      .hs_req(hs_req),
      .hs_gnt(hs_gnt),
      .hs_a(hs_a),
      .hs_b(hs_b),
      .hs_ctx('0),
      .pre_req('0),
      .pre_gnt(),
      .pre_a('0),
      .pre_b('0),
      .pre_ctx('0),
      .res_valid(res_valid),
      .res_p(res_p),
      .res_tag(res_tag)
  );

  initial begin
    fix_req = '0;
    fix_a   = '0;
    fix_b   = '0;
  end

  always @(negedge clk) begin
    fix_req[0] = ($urandom_range(99) < fix_pct);
    fix_req[1] = fix_req[0] && ($urandom_range(99) < 50);
  end

  // Records, offered on up to eight lanes of different sessions
  typedef struct {
    int sid;
    int blocks;
    gblock_t mask;
    gblock_t tag;
    gblock_t data[$];
  } hs_rec_t;

  hs_rec_t recs[$];
  hs_rec_t active[Lanes];
  bit busy[Lanes];
  int next_block[Lanes];
  int pick = 0;
  bit held = 1'b0;
  int gap_pct = 20;
  int sids_expected[$];
  gblock_t tags_expected[$];
  int tags_seen = 0;

  // Throughput counters
  bit measure = 1'b0;
  longint offered_cycles = 0;
  longint run_stalls = 0;
  longint finish_stalls = 0;
  longint blocks_taken = 0;
  longint records_done = 0;
  longint last_tag = 0;
  logic finishing;

  // A record is being finished from its last block to its tag
  assign finishing = (u_dut.state != u_dut.HS_RUN) || u_dut.tag_pending;

  initial begin
    hs.valid = 1'b0;
    hs.sid   = '0;
    hs.first = 1'b0;
    hs.last  = 1'b0;
    hs.data  = '0;
    hs.mask  = '0;
    foreach (busy[l]) busy[l] = 1'b0;
  end

  function automatic bit session_busy(int sid);
    foreach (busy[l]) begin
      if (busy[l] && active[l].sid == sid) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      held <= hs.valid && !hs.ready;
      if (hs.valid && hs.ready) begin
        next_block[pick]++;
        blocks_taken += measure;
        if (hs.last) begin
          sids_expected.push_back(active[pick].sid);
          tags_expected.push_back(active[pick].tag);
          busy[pick] <= 1'b0;
        end
      end
      if (measure && hs.valid) begin
        offered_cycles++;
        if (!hs.ready && !finishing) run_stalls++;
        if (!hs.ready && finishing) finish_stalls++;
      end
      if (hs.tag_valid) begin
        last_tag <= cyc;
        tags_seen++;
        records_done += measure;
        if (tags_expected.size() == 0) begin
          $error("tb_ghash_hs: tag with no record outstanding");
          errors++;
        end else begin
          automatic int want_sid = sids_expected.pop_front();
          automatic gblock_t want = tags_expected.pop_front();
          if (hs.tag_sid != sid_t'(want_sid) || hs.tag != want) begin
            $error("tb_ghash_hs: tag sid %0d %h, expected sid %0d %h", hs.tag_sid, hs.tag,
                   want_sid, want);
            errors++;
          end
        end
      end
    end
  end

  // Offer a block at each falling edge, holding an offered block until taken
  always @(negedge clk) begin
    if (!rst && !held) begin
      automatic int ready_lanes[$];
      for (int l = 0; l < Lanes; l++) begin
        if (!busy[l]) begin
          for (int k = 0; k < recs.size(); k++) begin
            if (!session_busy(recs[k].sid)) begin
              active[l] = recs[k];
              recs.delete(k);
              busy[l] = 1'b1;
              next_block[l] = 0;
              break;
            end
          end
        end
        if (busy[l]) ready_lanes.push_back(l);
      end
      hs.valid = 1'b0;
      if (ready_lanes.size() > 0 && $urandom_range(99) >= gap_pct) begin
        pick = ready_lanes[$urandom_range(ready_lanes.size()-1)];
        hs.valid = 1'b1;
        hs.sid = sid_t'(active[pick].sid);
        hs.first = (next_block[pick] == 0);
        hs.last = (next_block[pick] == active[pick].blocks - 1);
        hs.data = active[pick].data[next_block[pick]];
        hs.mask = active[pick].mask;
      end
    end
  end

  // Powers of the hash key, written as the precompute engine would
  task automatic write_powers(int sid, gblock_t power[8]);
    for (int p = 0; p < 8; p++) begin
      @(negedge clk);
      pow_we = 1'b1;
      pow_waddr = {SessW'(sid), HsChainW'(p)};
      pow_wdata = power[p];
    end
    @(negedge clk);
    pow_we = 1'b0;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((recs.size() > 0 || tags_expected.size() > 0 || busy.or()) && guard < WatchdogCycles) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WatchdogCycles) begin
      $error("tb_ghash_hs: records still open after %0d cycles", WatchdogCycles);
      errors++;
    end
  endtask

  initial begin
    string path;
    string word;
    string phase_name;
    int fd;
    pow_we = 1'b0;
    pow_waddr = '0;
    pow_wdata = '0;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ghash_hs_vectors.txt";
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    $display("[%0d] tb_ghash_hs: out of reset, reading %s", cyc, path);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("tb_ghash_hs: cannot open %s", path);
      errors++;
    end
    while (fd != 0 && $fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "#") begin
        string rest;
        void'($fgets(rest, fd));
      end else if (word == "P") begin
        int sid;
        gblock_t power[8];
        void'($fscanf(fd, "%d", sid));
        for (int p = 0; p < 8; p++) void'($fscanf(fd, "%h", power[p]));
        write_powers(sid, power);
      end else if (word == "phase") begin
        void'($fscanf(fd, "%s", phase_name));
        wait_idle();
        $display("[%0d] tb_ghash_hs: phase %s", cyc, phase_name);
        if (phase_name == "rate") begin
          gap_pct = 0;
          fix_pct = 0;
          measure = 1'b1;
        end else begin
          gap_pct = 20;
          fix_pct = 15;
        end
      end else if (word == "H") begin
        automatic hs_rec_t r;
        void'($fscanf(fd, "%d %d %h %h", r.sid, r.blocks, r.mask, r.tag));
        for (int k = 0; k < r.blocks; k++) begin
          string   d;
          gblock_t block;
          void'($fscanf(fd, "%s %h", d, block));
          r.data.push_back(block);
        end
        recs.push_back(r);
      end else if (word == "end") begin
        break;
      end
    end
    if (fd != 0) $fclose(fd);
    wait_idle();
    measure = 1'b0;
    $display("[%0d] tb_ghash_hs: %0d tags checked", cyc, tags_seen);
    $display("tb_ghash_hs: rate phase %0d blocks and %0d records in %0d offered cycles",
             blocks_taken, records_done, offered_cycles);
    $display("FIGURE ghash_hs_run_stall_cycles %0d cycles limit 0", run_stalls);
    $display("FIGURE ghash_hs_finish_cycles_per_record %0d cycles limit %0d",
             (records_done > 0) ? finish_stalls / records_done : 0, FinishLimit);
    $display("FIGURE ghash_hs_blocks_per_100_cycles %0d blocks limit >=%0d",
             (offered_cycles > 0) ? 100 * blocks_taken / offered_cycles : 0, RateLimit);
    if (run_stalls != 0) begin
      $error("tb_ghash_hs: blocks refused while no record was being finished");
      errors++;
    end
    if (tags_seen == 0) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (!rst && cyc - last_tag > WatchdogCycles && tags_seen > 0) begin
      $error("tb_ghash_hs: watchdog, no tag for %0d cycles", WatchdogCycles);
      $display("TEST FAILED");
      $finish;
    end
  end
endmodule
