// GHASH unit testbench

module tb_ghash;
  import mz_pkg::*;
  import mz_ghash_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ReadyTimeout = 5000;
  localparam int unsigned PowersWait = 200;
  localparam int unsigned HalfPeriod = 5;

  logic clk;
  logic rst;
  logic init_done;
  int errors;
  int checks;
  longint unsigned cycle;
  int seed;

  logic [CfgTemplates-1:0] tmpl_busy;

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_install_if install ();
  mz_aes_key_if key ();
  mz_ks_rd_if ks_pre ();
  mz_gh_tmpl_if tmpl ();
  mz_gh_fix_if fix ();
  mz_tag_if tag ();
  mz_gh_rdy_if rdy ();
  mz_hs_tag_if hs ();

  mz_ghash u_dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .install(install),
      .key(key),
      .ks_pre(ks_pre),
      .tmpl_busy(tmpl_busy),
      .tmpl(tmpl),
      .fix(fix),
      .tag(tag),
      .rdy(rdy),
      .hs(hs)
  );

  // Standalone multiplier for the bare products
  logic mul_valid;
  gblock_t mul_a;
  gblock_t mul_b;
  mul_tag_t mul_tag;
  logic mul_out_valid;
  gblock_t mul_out;
  mul_tag_t mul_out_tag;

  mz_ghash_mul u_mul (
      .clk(clk),
      .rst(rst),
      .in_valid(mul_valid),
      .in_a(mul_a),
      .in_b(mul_b),
      .in_tag(mul_tag),
      .out_valid(mul_out_valid),
      .out_p(mul_out),
      .out_tag(mul_out_tag)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("tb_ghash: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "tb_ghash: watchdog");
    end
  end

  // The unit reads no register, so cfg is left undriven


  // ---------------------------------------------------------------------------
  // Keystream buffer model: read port with random grants, two-cycle data
  // ---------------------------------------------------------------------------

  gblock_t ks_mem[2*CfgSessions][KsBlocksPerRecord];
  logic [1:0] ks_stage_valid;
  gblock_t [1:0] ks_stage_data;

  always @(negedge clk) begin
    ks_pre.gnt <= ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (rst) begin
      ks_stage_valid <= '0;
    end else begin
      ks_stage_valid   <= {ks_stage_valid[0], ks_pre.req && ks_pre.gnt};
      ks_stage_data[0] <= ks_mem[2*int'(ks_pre.sid)+int'(ks_pre.slot)][ks_pre.block];
      ks_stage_data[1] <= ks_stage_data[0];
    end
  end

  assign ks_pre.rsp  = ks_stage_valid[1];
  assign ks_pre.data = ks_stage_data[1];

  // ---------------------------------------------------------------------------
  // Template store model
  // ---------------------------------------------------------------------------

  logic [511:0] row_mem[CfgTemplates][StoredRows];
  logic [RowLatency-1:0][511:0] row_stage;

  // The fire path takes the row port in row_deny percent of the cycles
  int row_deny;

  always @(negedge clk) begin
    tmpl.row_gnt <= ($urandom_range(0, 99) >= row_deny);
  end

  always @(posedge clk) begin
    row_stage[0] <= row_mem[tmpl.row_tmpl][tmpl.row_index];
    row_stage[1] <= row_stage[0];
  end

  assign tmpl.row_data = row_stage[RowLatency-1];

  // ---------------------------------------------------------------------------
  // Fire checks
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    job_id_t id;
    logic alt;
    gblock_t tag;
    logic [15:0] sum;
    logic stale;
  } fire_exp_t;

  fire_exp_t fire_queue[$];
  job_id_t next_id;

  // Template binding and arming as the stimulus set them
  int tmpl_session[CfgTemplates];
  bit tmpl_armed[CfgTemplates];

  // Rebuild timing: cycles from the release, 3 cycles ahead of the clear
  localparam int unsigned ReleaseToClear = 3;
  localparam int unsigned ClearToFill = 31;
  longint unsigned cipher_free;
  int rebuilds_open;
  int rebuild_worst;
  int rebuild_count;

  function automatic bit session_built(int sid, int slot);
    for (int t = 0; t < CfgTemplates; t++) begin
      if (tmpl_armed[t] && tmpl_session[t] == sid && !rdy.ready_all[2*t+slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_built();
    for (int t = 0; t < CfgTemplates; t++) begin
      if (tmpl_armed[t] && rdy.ready_all[2*t+:2] != 2'b11) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Release a rebuild as the keystream buffer would, then time it
  task automatic rebuild(int sid, int slot, rec_t r, gblock_t blocks[KsBlocksPerRecord]);
    longint unsigned start;
    longint unsigned fill_at;
    int took;
    @(negedge clk);
    start = cycle;
    ks_pre.clear = 1'b1;
    ks_pre.clear_sid = sid_t'(sid);
    ks_pre.clear_slot = slot[0];
    ks_pre.clear_rec = r;
    @(negedge clk);
    ks_pre.clear = 1'b0;

    // The cipher takes one block a cycle, so a rebuild waits for the one ahead
    fill_at = start + ClearToFill;
    if (fill_at < cipher_free) fill_at = cipher_free;
    cipher_free = fill_at + KsBlocksPerRecord;
    while (cycle < fill_at) @(negedge clk);
    for (int k = 0; k < KsBlocksPerRecord; k++) begin
      ks_mem[2*sid+slot][k] = blocks[k];
      ks_pre.fill = 1'b1;
      ks_pre.fill_sid = sid_t'(sid);
      ks_pre.fill_slot = slot[0];
      ks_pre.fill_block = mz_aes_pkg::KsBlockW'(k);
      ks_pre.fill_data = blocks[k];
      ks_pre.fill_rec = r;
      @(negedge clk);
      ks_pre.fill = 1'b0;
    end
    ks_pre.built = 1'b1;
    ks_pre.built_sid = sid_t'(sid);
    ks_pre.built_slot = slot[0];
    ks_pre.built_rec = r;
    @(negedge clk);
    ks_pre.built = 1'b0;
    while (!session_built(sid, slot) && cycle - start < ReadyTimeout) @(negedge clk);
    took = int'(cycle - start) + ReleaseToClear;
    if (!session_built(sid, slot)) begin
      $display(
          "tb_ghash: ERROR rebuild of session %0d slot %0d not done after %0d cycles (cycle %0d)",
          sid, slot, took, cycle);
      errors++;
    end
    if (took > rebuild_worst) rebuild_worst = took;
    rebuild_count++;
    rebuilds_open--;
  endtask

  always @(posedge clk) begin
    if (!rst && tag.valid) begin
      if (fire_queue.size() == 0) begin
        $display("tb_ghash: ERROR tag output with no fire outstanding");
        errors++;
      end else begin
        fire_exp_t expect_fire;
        expect_fire = fire_queue.pop_front();
        checks++;
        if (cycle != expect_fire.due || tag.id != expect_fire.id || tag.alt != expect_fire.alt
            || tag.stale != expect_fire.stale
            || (!expect_fire.stale && (tag.gcm_tag != expect_fire.tag || tag.tcp_sum != expect_fire.sum)))
        begin
          $display(
              "tb_ghash: ERROR fire id %0d alt %0d at cycle %0d (due %0d): tag %h sum %h stale %0d, expected %h %h %0d",
              tag.id, tag.alt, cycle, expect_fire.due, tag.gcm_tag, tag.tcp_sum, tag.stale,
              expect_fire.tag, expect_fire.sum, expect_fire.stale);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host-send driver: records of two sessions interleaved at random blocks
  // ---------------------------------------------------------------------------

  typedef struct {
    sid_t sid;
    int blocks;
    gblock_t mask;
    gblock_t tag;
    gblock_t data[];
  } hs_job_t;

  hs_job_t hs_jobs[$];
  hs_job_t hs_active[2];
  logic [1:0] hs_busy;
  logic hs_held;
  int hs_next[2];
  int hs_pick;
  typedef struct {
    sid_t sid;
    gblock_t tag;
  } hs_exp_t;
  hs_exp_t hs_expect[$];
  int hs_done;
  int hs_total;

  initial begin
    hs.valid = 1'b0;
    hs.sid   = '0;
    hs.first = 1'b0;
    hs.last  = 1'b0;
    hs.data  = '0;
    hs.mask  = '0;
    hs_busy  = '0;
    hs_held  = 1'b0;
    hs_pick  = 0;
  end

  always @(posedge clk) begin
    if (!rst) begin
      // Retire the block taken in this cycle
      hs_held <= hs.valid && !hs.ready;
      if (hs.valid && hs.ready) begin
        hs_next[hs_pick]++;
        if (hs.last) begin
          hs_expect.push_back('{sid: hs.sid, tag: hs_active[hs_pick].tag});
          hs_busy[hs_pick] <= 1'b0;
        end
      end
      if (hs.tag_valid) begin
        if (hs_expect.size() == 0) begin
          $display("tb_ghash: ERROR host-send tag with no record outstanding");
          errors++;
        end else begin
          hs_exp_t expect_hs;
          expect_hs = hs_expect.pop_front();
          checks++;
          hs_done++;
          if (hs.tag_sid != expect_hs.sid || hs.tag != expect_hs.tag) begin
            $display("tb_ghash: ERROR host-send tag sid %0d %h, expected sid %0d %h", hs.tag_sid,
                     hs.tag, expect_hs.sid, expect_hs.tag);
            errors++;
          end else begin
            $display("tb_ghash: host-send record %0d of %0d on session %0d checked", hs_done,
                     hs_total, hs.tag_sid);
          end
        end
      end
    end
  end

  // Offer the next block at each falling edge, keeping an offered block until taken
  always @(negedge clk) begin
    if (!rst && !hs_held) begin
      // Start the oldest record of a session that has none in progress
      for (int lane = 0; lane < 2; lane++) begin
        if (!hs_busy[lane]) begin
          for (int k = 0; k < hs_jobs.size(); k++) begin
            if (!hs_busy[1-lane] || hs_jobs[k].sid != hs_active[1-lane].sid) begin
              hs_active[lane] = hs_jobs[k];
              hs_jobs.delete(k);
              hs_busy[lane] = 1'b1;
              hs_next[lane] = 0;
              break;
            end
          end
        end
      end
      hs.valid = 1'b0;
      if (hs_busy != '0 && $urandom_range(0, 4) != 0) begin
        if (hs_busy == 2'b11) begin
          hs_pick = $urandom_range(0, 1);
        end else begin
          hs_pick = hs_busy[0] ? 0 : 1;
        end
        hs.valid = 1'b1;
        hs.sid   = hs_active[hs_pick].sid;
        hs.first = hs_next[hs_pick] == 0;
        hs.last  = hs_next[hs_pick] == hs_active[hs_pick].blocks - 1;
        hs.data  = hs_active[hs_pick].data[hs_next[hs_pick]];
        hs.mask  = hs_active[hs_pick].mask;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic run_products(ref gblock_t a[$], ref gblock_t b[$], ref gblock_t p[$]);
    int seen;
    seen = 0;
    fork
      begin
        for (int k = 0; k < a.size(); k++) begin
          @(negedge clk);
          mul_valid = 1'b1;
          mul_a = a[k];
          mul_b = b[k];
          mul_tag = '{client: CLIENT_FIX, ctx: MulCtxW'(k)};
        end
        @(negedge clk);
        mul_valid = 1'b0;
      end
      begin
        while (seen < a.size()) begin
          @(posedge clk);
          if (mul_out_valid) begin
            checks++;
            if (mul_out != p[seen] || mul_out_tag.ctx != MulCtxW'(seen)) begin
              $display("tb_ghash: ERROR product %0d: %h, expected %h", seen, mul_out, p[seen]);
              errors++;
            end
            seen++;
          end
        end
      end
    join
    @(negedge clk);
    $display("tb_ghash: %0d products checked", a.size());
  endtask

  task automatic wait_ready(tmpl_t t, logic slot);
    int waited;
    waited   = 0;
    rdy.tmpl = t;
    rdy.slot = slot;
    @(negedge clk);
    @(negedge clk);
    while (!rdy.ready) begin
      @(negedge clk);
      waited++;
      if (waited > ReadyTimeout) begin
        $display("tb_ghash: ERROR template %0d slot %0d never became ready", t, slot);
        errors++;
        return;
      end
    end
  endtask

  task automatic drive_fire(tmpl_t t, rec_t r, logic alt,
                            logic [MaxPatchedBlocks-1:0][127:0] blocks, gblock_t exp_tag,
                            logic [15:0] exp_sum, logic exp_stale);
    fix.valid = 1'b1;
    fix.id = next_id;
    fix.alt = alt;
    fix.tmpl = t;
    fix.rec = r;
    fix.blocks = blocks;
    @(posedge clk);
    while (!fix.ready) begin
      @(posedge clk);
    end
    fire_queue.push_back('{due: cycle + FixLatency, id: next_id, alt: alt, tag: exp_tag,
                         sum: exp_sum, stale: exp_stale});
    next_id++;
    @(negedge clk);
    fix.valid = 1'b0;
    // Hold the blocks until the unit samples them
    repeat (FixBlockLead) @(negedge clk);
  endtask

  initial begin
    int file;
    string path;
    string kind;
    int code;
    gblock_t prod_a[$];
    gblock_t prod_b[$];
    gblock_t prod_p[$];
    int fires;
    int line_count;

    errors = 0;
    checks = 0;
    cycle = 0;
    next_id = '0;
    fires = 0;
    hs_done = 0;
    hs_total = 0;
    rebuilds_open = 0;
    cipher_free = 0;
    rebuild_worst = 0;
    rebuild_count = 0;
    foreach (tmpl_armed[t]) begin
      tmpl_armed[t]   = 1'b0;
      tmpl_session[t] = -1;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("row_deny=%d", row_deny)) row_deny = 25;
    void'($urandom(seed));

    rst = 1'b1;
    tmpl_busy = '0;
    install.valid = 1'b0;
    install.sid = '0;
    install.gen = '0;
    install.active = 1'b0;
    install.words = '0;
    key.valid = 1'b0;
    key.ready = 1'b1;
    key.done = 1'b0;
    key.done_sid = '0;
    key.h = '0;
    key.sid = '0;
    key.gen = '0;
    key.mode = MODE_TCP;
    key.key = '0;
    key.iv = '0;
    key.rec = '0;
    ks_pre.clear = 1'b0;
    ks_pre.clear_sid = '0;
    ks_pre.clear_slot = 1'b0;
    ks_pre.built = 1'b0;
    ks_pre.built_sid = '0;
    ks_pre.built_slot = 1'b0;
    ks_pre.built_rec = '0;
    ks_pre.fill = 1'b0;
    ks_pre.fill_sid = '0;
    ks_pre.fill_slot = 1'b0;
    ks_pre.fill_block = '0;
    ks_pre.fill_data = '0;
    ks_pre.fill_rec = '0;
    ks_pre.clear_rec = '0;
    tmpl.load_valid = 1'b0;
    tmpl.load_tmpl = '0;
    tmpl.load_sid = '0;
    tmpl.load_len = '0;
    tmpl.load_blocks = '0;
    fix.valid = 1'b0;
    fix.id = '0;
    fix.alt = 1'b0;
    fix.tmpl = '0;
    fix.rec = '0;
    fix.blocks = '0;
    rdy.tmpl = '0;
    rdy.slot = 1'b0;
    mul_valid = 1'b0;
    mul_a = '0;
    mul_b = '0;
    mul_tag = '0;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ghash_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("tb_ghash: cannot open %s", path);
      $display("TEST FAILED");
      $fatal(1, "tb_ghash: no vectors");
    end

    tick(5);
    rst = 1'b0;
    tick(2);
    if (!init_done) begin
      $display("tb_ghash: ERROR init_done low after reset");
      errors++;
    end
    $display("tb_ghash: reset done, reading %s", path);

    line_count = 0;
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%s", kind);
      if (code != 1) break;
      line_count++;
      if (kind == "#") begin
        void'($fgets(path, file));
      end else if (kind == "P") begin
        gblock_t a;
        gblock_t b;
        gblock_t p;
        code = $fscanf(file, "%h %h %h", a, b, p);
        prod_a.push_back(a);
        prod_b.push_back(b);
        prod_p.push_back(p);
      end else if (kind == "S") begin
        int sid;
        logic [127:0] h;
        if (prod_a.size() != 0) begin
          run_products(prod_a, prod_b, prod_p);
          prod_a.delete();
        end
        code = $fscanf(file, "%d %h", sid, h);
        install.valid = 1'b1;
        install.sid = sid_t'(sid);
        install.gen = 4'd1;
        install.active = 1'b1;
        install.words = '0;
        install.words[0][41:40] = MODE_AES128;
        tick();
        install.valid = 1'b0;
        tick(3);
        key.done = 1'b1;
        key.done_sid = sid_t'(sid);
        key.h = h;
        tick();
        key.done = 1'b0;
        tick(PowersWait);
        $display("tb_ghash: session %0d installed", sid);
      end else if (kind == "T") begin
        int t;
        int sid;
        int len;
        logic [15:0] blocks;
        logic [511:0] row[4];
        code = $fscanf(file, "%d %d %d %h %h %h %h %h", t, sid, len, blocks, row[0], row[1], row[2],
                       row[3]);
        for (int r = 0; r < 4; r++) row_mem[t][r] = row[r];
        tmpl_session[t] = sid;
        tmpl.load_valid = 1'b1;
        tmpl.load_tmpl = tmpl_t'(t);
        tmpl.load_sid = sid_t'(sid);
        tmpl.load_len = TmplLenW'(len);
        tmpl.load_blocks = blocks;
        tick();
        tmpl.load_valid = 1'b0;
        tick();
        $display("tb_ghash: template %0d loaded, %0d bytes, patched blocks %h", t, len, blocks);
      end else if (kind == "K") begin
        int   sid;
        int   slot;
        rec_t r;
        code = $fscanf(file, "%d %d %d", sid, slot, r);
        for (int k = 0; k < KsBlocksPerRecord; k++) begin
          code = $fscanf(file, "%h", ks_mem[2*sid+slot][k]);
        end
        // Clear the slot and announce each block as the buffer writes it
        ks_pre.clear = 1'b1;
        ks_pre.clear_sid = sid_t'(sid);
        ks_pre.clear_slot = slot[0];
        ks_pre.clear_rec = r;
        tick();
        ks_pre.clear = 1'b0;
        for (int k = 0; k < KsBlocksPerRecord; k++) begin
          while ($urandom_range(0, 3) == 0) tick();
          ks_pre.fill = 1'b1;
          ks_pre.fill_sid = sid_t'(sid);
          ks_pre.fill_slot = slot[0];
          ks_pre.fill_block = mz_aes_pkg::KsBlockW'(k);
          ks_pre.fill_data = ks_mem[2*sid+slot][k];
          ks_pre.fill_rec = r;
          tick();
          ks_pre.fill = 1'b0;
        end
        ks_pre.built = 1'b1;
        ks_pre.built_sid = sid_t'(sid);
        ks_pre.built_slot = slot[0];
        ks_pre.built_rec = r;
        tick();
        ks_pre.built = 1'b0;
        tick();
      end else if (kind == "C") begin
        int sid;
        int slot;
        code = $fscanf(file, "%d %d", sid, slot);
        ks_pre.clear = 1'b1;
        ks_pre.clear_sid = sid_t'(sid);
        ks_pre.clear_slot = slot[0];
        ks_pre.clear_rec = '1;
        tick();
        ks_pre.clear = 1'b0;
        tick(2);
      end else if (kind == "B") begin
        int t;
        int value;
        code = $fscanf(file, "%d %d", t, value);
        tmpl_busy[t] = value[0];
        tmpl_armed[t] = value[0];
        tick();
      end else if (kind == "F" || kind == "X") begin
        int t;
        rec_t r;
        int alt;
        logic [MaxPatchedBlocks-1:0][127:0] blocks;
        gblock_t exp_tag;
        logic [15:0] exp_sum;
        blocks = '0;
        exp_tag = '0;
        exp_sum = '0;
        alt = 0;
        if (kind == "F") begin
          code = $fscanf(file, "%d %d %d", t, r, alt);
          for (int k = 0; k < MaxPatchedBlocks; k++) begin
            code = $fscanf(file, "%h", blocks[k]);
          end
          code = $fscanf(file, "%h %h", exp_tag, exp_sum);
          wait_ready(tmpl_t'(t), r[0]);
        end else begin
          code = $fscanf(file, "%d %d", t, r);
        end
        drive_fire(tmpl_t'(t), r, alt[0], blocks, exp_tag, exp_sum, kind == "X");
        fires++;
        if (fires % 8 == 0) $display("tb_ghash: %0d fires driven", fires);
      end else if (kind == "H") begin
        hs_job_t job;
        int sid;
        string d;
        code = $fscanf(file, "%d %d %h %h", sid, job.blocks, job.mask, job.tag);
        job.sid = sid_t'(sid);
        job.data = new[job.blocks];
        for (int k = 0; k < job.blocks; k++) begin
          code = $fscanf(file, "%s %h", d, job.data[k]);
        end
        hs_jobs.push_back(job);
        hs_total++;
      end else if (kind == "R") begin
        int sid;
        int slot;
        rec_t r;
        gblock_t blocks[KsBlocksPerRecord];
        code = $fscanf(file, "%d %d %d", sid, slot, r);
        for (int k = 0; k < KsBlocksPerRecord; k++) code = $fscanf(file, "%h", blocks[k]);
        rebuilds_open++;
        fork
          rebuild(sid, slot, r, blocks);
        join_none
        tick();
      end else if (kind == "A") begin
        int t;
        string name;
        int limit;
        int waited;
        code = $fscanf(file, "%d %s %d", t, name, limit);
        tmpl_busy[t] = 1'b1;
        tmpl_armed[t] = 1'b1;
        waited = 0;
        while (rdy.ready_all[2*t+:2] != 2'b11 && waited < ReadyTimeout) begin
          tick();
          waited++;
        end
        $display("tb_ghash: template %0d armed and fireable on both records after %0d cycles", t,
                 waited);
        $display("FIGURE %s %0d cycles limit %0d", name, waited, limit);
        if (waited > limit) begin
          $display("tb_ghash: ERROR %s %0d cycles, limit %0d", name, waited, limit);
          errors++;
        end
      end else if (kind == "W") begin
        int n;
        code = $fscanf(file, "%d", n);
        tick(n);
      end else if (kind == "Y") begin
        int waited;
        waited = 0;
        while (!all_built() && waited < 200000) begin
          tick();
          waited++;
        end
        if (!all_built()) begin
          $display("tb_ghash: ERROR armed templates not built after %0d cycles", waited);
          errors++;
        end else begin
          $display("tb_ghash: every armed template built after %0d cycles", waited);
        end
      end else if (kind == "Q") begin
        string name;
        int limit;
        code = $fscanf(file, "%s %d", name, limit);
        while (rebuilds_open > 0) tick();
        $display("tb_ghash: %0d rebuilds timed", rebuild_count);
        if (limit > 0) begin
          $display("FIGURE %s %0d cycles limit %0d", name, rebuild_worst, limit);
          if (rebuild_worst > limit) begin
            $display("tb_ghash: ERROR %s %0d cycles, limit %0d", name, rebuild_worst, limit);
            errors++;
          end
        end else begin
          $display("tb_ghash: %s %0d cycles", name, rebuild_worst);
        end
        rebuild_worst = 0;
        rebuild_count = 0;
      end else if (kind == "E") begin
        break;
      end else begin
        $display("tb_ghash: ERROR unknown line kind %s", kind);
        errors++;
        break;
      end
    end
    $fclose(file);

    // Let the host sends and the last fires finish
    begin
      int waited;
      waited = 0;
      while ((hs_done < hs_total || fire_queue.size() != 0) && waited < 100000) begin
        tick();
        waited++;
      end
    end
    if (hs_done != hs_total) begin
      $display("tb_ghash: ERROR %0d of %0d host-send tags came back", hs_done, hs_total);
      errors++;
    end
    if (fire_queue.size() != 0) begin
      $display("tb_ghash: ERROR %0d fires without a tag", fire_queue.size());
      errors++;
    end

    $display("tb_ghash: %0d checks, %0d errors, %0d fires, %0d host-send records", checks, errors,
             fires, hs_done);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
