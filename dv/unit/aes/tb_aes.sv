// AES unit testbench

module tb_aes;
  import mz_pkg::*;
  import mz_aes_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned BuiltTimeout = 5000;
  localparam int unsigned MinMixedPairs = 50;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned SampleDelay = 2;

  logic clk;
  logic rst;
  logic init_done;
  int errors;
  longint unsigned cycle;

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_aes_key_if key ();
  mz_install_if install ();
  mz_rec_if rec ();
  mz_ks_rd_if ks_fire ();
  mz_ks_rd_if ks_pre ();
  mz_ks_job_if ks_job ();
  mz_gh_tmpl_if tmpl ();

  mz_aes u_dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .key(key),
      .install(install),
      .rec(rec),
      .ks_fire(ks_fire),
      .ks_pre(ks_pre),
      .ks_job(ks_job),
      .tmpl(tmpl)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  function automatic block_t swap_bytes(input block_t value);
    block_t swapped;
    for (int i = 0; i < 16; i++) begin
      swapped[8*i+:8] = value[127-8*i-:8];
    end
    return swapped;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("tb_aes: %s", message);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("tb_aes: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "tb_aes: watchdog");
    end
  end

  // Record status seen on both read ports
  rec_t last_built[int];
  int built_count[int];
  int clear_count[int];
  longint unsigned release_cycle[int];
  bit held_slot[int];
  longint unsigned release_max;
  longint unsigned give_cycle[int];
  longint unsigned rebuild_max;
  longint unsigned rebuild_sum;
  int rebuilds;

  // Every drive happens at the falling edge and every sample a little later,
  // when the inputs of the next rising edge have settled
  always @(negedge clk) begin
    #(SampleDelay);
    if (!rst && ks_fire.built) begin
      last_built[{ks_fire.built_sid, ks_fire.built_slot}] = ks_fire.built_rec;
      built_count[{ks_fire.built_sid, ks_fire.built_slot}]++;
      // Time a held rebuild from its release
      if (release_cycle.exists({ks_fire.built_sid, ks_fire.built_slot})) begin
        if (cycle - release_cycle[{ks_fire.built_sid, ks_fire.built_slot}] > release_max) begin
          release_max = cycle - release_cycle[{ks_fire.built_sid, ks_fire.built_slot}];
        end
        release_cycle.delete({ks_fire.built_sid, ks_fire.built_slot});
      end
      // Time each rebuild from its give, when nothing held it
      if (give_cycle.exists({ks_fire.built_sid, ks_fire.built_slot})) begin
        rebuild_sum += cycle - give_cycle[{ks_fire.built_sid, ks_fire.built_slot}];
        if (cycle - give_cycle[{ks_fire.built_sid, ks_fire.built_slot}] > rebuild_max) begin
          rebuild_max = cycle - give_cycle[{ks_fire.built_sid, ks_fire.built_slot}];
        end
        rebuilds++;
        give_cycle.delete({ks_fire.built_sid, ks_fire.built_slot});
      end
    end
    if (!rst && ks_fire.clear) begin
      clear_count[{ks_fire.clear_sid, ks_fire.clear_slot}]++;
    end
    if (!rst && (ks_pre.built != ks_fire.built || ks_pre.clear != ks_fire.clear)) begin
      fail("record status differs between the read ports");
    end
  end

  // Count adjacent blocks of different key sizes entering the pipeline
  int   mixed_pairs;
  logic last_aes256;
  logic last_valid;

  always @(negedge clk) begin
    #(SampleDelay);
    if (rst) begin
      last_valid = 1'b0;
    end else begin
      if (u_dut.pipe_valid) begin
        if (last_valid && u_dut.pipe_tag.aes256 != last_aes256) begin
          mixed_pairs++;
        end
        last_aes256 = u_dut.pipe_tag.aes256;
      end
      last_valid = u_dut.pipe_valid;
    end
  end

  // Random fire reads, so that precompute reads meet contention
  logic noise_en;
  logic fire_user;

  always @(negedge clk) begin
    if (!fire_user) begin
      ks_fire.req   = noise_en && ($urandom_range(2) == 0);
      ks_fire.sid   = sid_t'($urandom_range(CfgSessions - 1));
      ks_fire.slot  = 1'($urandom_range(1));
      ks_fire.block = ks_block_t'($urandom_range(KsBlocksPerRecord - 1));
    end
  end

  task automatic read_block(input bit use_pre, input int sid, input bit slot, input int index,
                            output block_t data);
    logic accepted;
    @(negedge clk);
    if (use_pre) begin
      ks_pre.req   = 1'b1;
      ks_pre.sid   = sid_t'(sid);
      ks_pre.slot  = slot;
      ks_pre.block = ks_block_t'(index);
      do begin
        #(SampleDelay);
        accepted = ks_pre.gnt;
        @(negedge clk);
      end while (!accepted);
      ks_pre.req = 1'b0;
      for (int i = 1; i < KsReadLatency; i++) begin
        #(SampleDelay);
        if (ks_pre.rsp) fail("precompute response too early");
        @(negedge clk);
      end
      #(SampleDelay);
      if (!ks_pre.rsp) fail("precompute response missing at the fixed latency");
      data = ks_pre.data;
    end else begin
      fire_user = 1'b1;
      ks_fire.req = 1'b1;
      ks_fire.sid = sid_t'(sid);
      ks_fire.slot = slot;
      ks_fire.block = ks_block_t'(index);
      #(SampleDelay);
      if (!ks_fire.gnt) fail("fire read refused");
      @(negedge clk);
      fire_user = 1'b0;
      repeat (KsReadLatency - 1) @(negedge clk);
      #(SampleDelay);
      if (!ks_fire.rsp) fail("fire response missing at the fixed latency");
      data = ks_fire.data;
    end
  endtask

  // Template length loaded on every session, and the last keystream block
  // that a rebuild writes for it: J0, then the body and the content type byte
  int span_len;
  int span_last;
  bit active[int];

  task automatic load_template(input int sid, input int len);
    @(negedge clk);
    tmpl.load_valid = 1'b1;
    tmpl.load_sid   = sid_t'(sid);
    tmpl.load_len   = TmplLenW'(len);
    @(negedge clk);
    tmpl.load_valid = 1'b0;
  endtask

  task automatic load_all(input int len);
    $display("tb_aes: %0d-byte template loaded on every session, blocks 0 to %0d rebuilt", len,
             (len + 16) / 16);
    for (int sid = 0; sid < CfgSessions; sid++) begin
      load_template(sid, len);
    end
  endtask

  // Expected records, kept for the hold check
  block_t expected_block[string];

  function automatic string block_name(input int sid, input rec_t number, input int index);
    return $sformatf("%0d:%016h:%0d", sid, number, index);
  endfunction

  task automatic check_record(input int sid, input rec_t number);
    int waited;
    block_t data;
    block_t want;
    int slot_key;
    slot_key = {sid_t'(sid), number[0]};
    waited   = 0;
    while (!(last_built.exists(
        slot_key
    ) && last_built[slot_key] == number)) begin
      @(posedge clk);
      waited++;
      if (waited > BuiltTimeout) begin
        fail($sformatf("session %0d record %016h never built", sid, number));
        return;
      end
    end
    for (int index = 0; index <= span_last; index++) begin
      read_block(1'($urandom_range(1)), sid, number[0], index, data);
      want = expected_block[block_name(sid, number, index)];
      if (data !== swap_bytes(want)) begin
        fail($sformatf(
             "session %0d record %016h block %0d: got %h expected %h",
             sid,
             number,
             index,
             swap_bytes(
                 data
             ),
             want
             ));
      end
    end
  endtask

  // Host-send jobs: requests in order, blocks checked as they leave
  block_t job_expected[$];
  bit job_last_expected[$];

  always @(negedge clk) begin
    ks_job.data_ready = ($urandom_range(9) < 7);
    #(SampleDelay);
    if (!rst && ks_job.data_valid && ks_job.data_ready) begin
      if (job_expected.size() == 0) begin
        fail("keystream block without a job");
      end else begin
        if (ks_job.data !== swap_bytes(job_expected[0])) begin
          fail($sformatf("job block: got %h expected %h", swap_bytes(ks_job.data), job_expected[0]
               ));
        end
        if (ks_job.data_last !== job_last_expected[0]) fail("job last flag");
        void'(job_expected.pop_front());
        void'(job_last_expected.pop_front());
      end
    end
  end

  task automatic send_job(input int sid, input rec_t number, input logic [31:0] ctr,
                          input int count);
    logic accepted;
    @(negedge clk);
    ks_job.valid = 1'b1;
    ks_job.sid = sid_t'(sid);
    ks_job.rec = number;
    ks_job.ctr = ctr;
    ks_job.blocks = job_blocks_t'(count);
    do begin
      #(SampleDelay);
      accepted = ks_job.ready;
      @(negedge clk);
    end while (!accepted);
    ks_job.valid = 1'b0;
  endtask

  task automatic install_session(input int sid, input int generation, input int mode,
                                 input logic [255:0] key_value, input logic [95:0] iv,
                                 input rec_t number, input block_t h);
    logic accepted;
    @(negedge clk);
    key.valid = 1'b1;
    key.sid = sid_t'(sid);
    key.gen = gen_t'(generation);
    key.mode = mode_e'(mode);
    key.key = key_value;
    key.iv = iv;
    key.rec = number;
    do begin
      #(SampleDelay);
      accepted = key.ready;
      @(negedge clk);
    end while (!accepted);
    key.valid = 1'b0;
    do begin
      #(SampleDelay);
      accepted = key.done;
      if (!accepted) @(negedge clk);
    end while (!accepted);
    if (key.done_sid != sid_t'(sid)) fail("key ready for the wrong session");
    if (key.h !== h) fail($sformatf("session %0d hash key %h expected %h", sid, key.h, h));
  endtask

  task automatic pulse_give(input int sid, input rec_t number, input bit hold);
    @(negedge clk);
    rec.give = 1'b1;
    rec.give_sid = sid_t'(sid);
    rec.give_rec = number;
    rec.give_hold = hold;
    if (!hold) give_cycle[{sid_t'(sid), number[0]}] = cycle;
    else held_slot[sid] = number[0];
    @(negedge clk);
    rec.give = 1'b0;
  endtask

  task automatic pulse_release(input int sid);
    @(negedge clk);
    rec.read_done = 1'b1;
    rec.read_done_sid = sid_t'(sid);
    if (held_slot.exists(sid)) release_cycle[{sid_t'(sid), held_slot[sid]}] = cycle;
    @(negedge clk);
    rec.read_done = 1'b0;
  endtask

  task automatic pulse_handback(input int sid);
    @(negedge clk);
    install.valid = 1'b1;
    install.active = 1'b0;
    install.sid = sid_t'(sid);
    install.gen = '0;
    install.words = '0;
    @(negedge clk);
    install.valid = 1'b0;
  endtask

  task automatic wait_jobs();
    int waited;
    waited = 0;
    while (job_expected.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("jobs did not complete");
        return;
      end
    end
  endtask

  // Load a full-length template on the last installed session with both
  // records known, and check that both slots are rebuilt with every block
  task automatic grow_check();
    int sid;
    int count_before[2];
    int waited;
    rec_t number[2];
    block_t data;
    sid = -1;
    foreach (active[candidate]) begin
      if (last_built.exists(
              {sid_t'(candidate), 1'b0}
          ) && last_built.exists(
              {sid_t'(candidate), 1'b1}
          ) && expected_block.exists(
              block_name(candidate, last_built[{sid_t'(candidate), 1'b0}], 0)
          ) && expected_block.exists(
              block_name(candidate, last_built[{sid_t'(candidate), 1'b1}], 0)
          )) begin
        sid = candidate;
      end
    end
    if (sid < 0) begin
      fail("no installed session with both records known for the growth check");
      return;
    end
    for (int slot = 0; slot < 2; slot++) begin
      number[slot] = last_built[{sid_t'(sid), 1'(slot)}];
      count_before[slot] = built_count[{sid_t'(sid), 1'(slot)}];
    end
    $display("tb_aes: %0d-byte template loaded on session %0d", MaxTmplBytes, sid);
    load_template(sid, MaxTmplBytes);
    waited = 0;
    while (built_count[{sid_t'(sid), 1'b0}] == count_before[0] ||
           built_count[{sid_t'(sid), 1'b1}] == count_before[1]) begin
      @(posedge clk);
      waited++;
      if (waited > BuiltTimeout) begin
        fail($sformatf("session %0d not rebuilt after a longer template", sid));
        return;
      end
    end
    $display("tb_aes: both records of session %0d rebuilt %0d cycles after the load", sid, waited);
    span_last = KsBlocksPerRecord - 1;
    for (int slot = 0; slot < 2; slot++) begin
      if (last_built[{sid_t'(sid), 1'(slot)}] != number[slot]) begin
        fail($sformatf("slot %0d of session %0d rebuilt with another record", slot, sid));
      end
      check_record(sid, number[slot]);
    end
  endtask

  // Run the scenario file
  initial begin
    string path;
    string line;
    string command;
    int file;
    int sid;
    int generation;
    int mode;
    int count;
    int hold;
    int cycles;
    int records;
    int blocks;
    logic [255:0] key_value;
    logic [95:0] iv;
    rec_t number;
    logic [31:0] ctr;
    block_t h;
    block_t data;
    block_t values[KsBlocksPerRecord];
    int slot_key;
    int built_before;
    int clear_before;

    errors = 0;
    cycle = 0;
    mixed_pairs = 0;
    rebuild_max = 0;
    release_max = 0;
    rebuild_sum = 0;
    rebuilds = 0;
    noise_en = 1'b0;
    fire_user = 1'b0;
    key.valid = 1'b0;
    install.valid = 1'b0;
    rec.give = 1'b0;
    rec.read_done = 1'b0;
    ks_pre.req = 1'b0;
    ks_job.valid = 1'b0;
    tmpl.load_valid = 1'b0;
    records = 0;
    if (!$value$plusargs("span=%d", span_len)) span_len = MaxTmplBytes;
    span_last = (span_len + 16) / 16;
    blocks = 0;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/aes_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("tb_aes: cannot open %s", path);
      $display("TEST FAILED");
      $fatal(1, "tb_aes: no vectors");
    end

    rst = 1'b1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    while (!init_done) @(negedge clk);
    load_all(span_len);
    noise_en = 1'b1;

    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", command));
      case (command)
        "phase": begin
          void'($sscanf(line, "phase %s", command));
          $display("tb_aes: phase %s at cycle %0d", command, cycle);
        end
        "install": begin
          void'($sscanf(
              line, "install %d %d %d %h %h %h %h", sid, generation, mode, key_value, iv, number, h
          ));
          $display("tb_aes: install session %0d, AES-%0d, record %016h", sid,
                   (mode == 2) ? 256 : 128, number);
          install_session(sid, generation, mode, key_value, iv, number, h);
          active[sid] = 1'b1;
        end
        "record": begin
          void'($sscanf(
              line,
              "record %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              sid,
              number,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12],
              values[13],
              values[14],
              values[15],
              values[16],
              values[17]
          ));
          for (int i = 0; i < KsBlocksPerRecord; i++) begin
            expected_block[block_name(sid, number, i)] = values[i];
          end
          check_record(sid, number);
          records++;
        end
        "job": begin
          void'($sscanf(line, "job %d %h %h %d", sid, number, ctr, count));
          for (int i = 0; i < count; i++) begin
            void'($fgets(line, file));
            void'($sscanf(line, "block %h", data));
            job_expected.push_back(data);
            job_last_expected.push_back(i == count - 1);
          end
          blocks += count;
          $display("tb_aes: job of %0d blocks on session %0d", count, sid);
          send_job(sid, number, ctr, count);
        end
        "give": begin
          void'($sscanf(line, "give %d %h %d", sid, number, hold));
          pulse_give(sid, number, 1'(hold));
        end
        "held": begin
          void'($sscanf(line, "held %d %h %d", sid, number, cycles));
          slot_key = {sid_t'(sid), number[0]};
          built_before = built_count.exists(slot_key) ? built_count[slot_key] : 0;
          clear_before = clear_count.exists(slot_key) ? clear_count[slot_key] : 0;
          repeat (cycles) @(posedge clk);
          if ((built_count.exists(
                  slot_key
              ) ? built_count[slot_key] : 0) != built_before || (clear_count.exists(
                  slot_key
              ) ? clear_count[slot_key] : 0) != clear_before) begin
            fail($sformatf("session %0d slot %0d rewritten while held", sid, number[0]));
          end
          for (int index = 0; index <= span_last; index += span_last) begin
            read_block(1'b0, sid, number[0], index, data);
            if (data !== swap_bytes(expected_block[block_name(sid, number, index)])) begin
              fail($sformatf("held record of session %0d changed", sid));
            end
          end
        end
        "release": begin
          void'($sscanf(line, "release %d", sid));
          pulse_release(sid);
        end
        "handback": begin
          void'($sscanf(line, "handback %d", sid));
          pulse_handback(sid);
          active.delete(sid);
        end
        "sync":  wait_jobs();
        "reset": begin
          // Cut the job and rebuilds in flight, then start again from an install
          void'($sscanf(line, "reset %d", cycles));
          repeat (cycles) @(negedge clk);
          $display("tb_aes: reset at cycle %0d with %0d job blocks outstanding", cycle,
                   job_expected.size());
          rst = 1'b1;
          repeat (3) @(negedge clk);
          job_expected.delete();
          job_last_expected.delete();
          last_built.delete();
          give_cycle.delete();
          release_cycle.delete();
          built_count.delete();
          clear_count.delete();
          active.delete();
          rst = 1'b0;
          while (!init_done) @(negedge clk);
          load_all(span_len);
        end
        "end":   break;
        default: fail($sformatf("unknown line: %s", line));
      endcase
    end
    $fclose(file);
    wait_jobs();
    repeat (50) @(posedge clk);

    // A longer template rebuilds both records of an installed session in full
    if (span_last < KsBlocksPerRecord - 1) grow_check();

    $display("tb_aes: %0d records and %0d job blocks checked, %0d adjacent mixed-size blocks",
             records, blocks, mixed_pairs);
    $display("tb_aes: held record rebuild from release to built: max %0d cycles", release_max);
    $display("tb_aes: record rebuild from give to built: %0d rebuilds, mean %0d, max %0d cycles",
             rebuilds, (rebuilds != 0) ? rebuild_sum / rebuilds : 0, rebuild_max);
    if (mixed_pairs < MinMixedPairs) fail("sessions of both key sizes never interleaved");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_aes: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
