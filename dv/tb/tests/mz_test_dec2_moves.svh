// Reservations across table moves

class mz_test_dec2_moves extends mz_fill_test;
  function new(mz_tb_env env);
    super.new(env, "dec2_moves");
    watchdog_cycles = 3000000;
  endfunction

  // Fire a trigger on its own instrument until it stops, count every outcome
  task spend(logic [31:0] instr, int trg, int expected);
    for (int i = 0; i < expected + 3; i++) begin
      send_tick(make_tick(instr, 64'd1));
      env.wait_cycles(150);
    end
    check(fires_of(trg) + refusals_of(trg) == expected, $sformatf(
          "trigger %0d reported %0d fires, expected %0d",
          trg,
          fires_of(
              trg
          ) + refusals_of(
              trg
          ),
          expected
          ));
  endtask

  task body();
    mz_session_cfg cfg = new(0);
    logic [15:0] tag;
    int moved = 0;
    open_session(cfg);
    load_order(0, 0, 64);

    // MODIFY entering right behind a reserving tick: the new count starts after it
    progress("MODIFY behind a hit");
    arm_ok(2000, 0, 32'h00e20000, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    send_tick(make_tick(32'h00e20000, 64'd1));
    modify(2000, 0, 32'h00e20000, 1'b1, mz_pkg::COND_ANY, 64'd0, 1, mz_pkg::SPEC_HEADER, tag);
    expect_ok(tag, "MODIFY");
    spend(32'h00e20000, 2000, 2);

    // Eight bid triggers fill both buckets of one instrument, so an ask trigger on it
    // lands in the CAM; a DISARM right behind its hit frees a way and the drain moves it
    progress("CAM drain behind a hit");
    for (int i = 0; i < 8; i++)
      arm_ok(2010 + i, 0, 32'h00e21000, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_ANY);
    arm_ok(2020, 0, 32'h00e21000, 64'd0, 3, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    check(env.model.triggers[2020].in_cam, "the ask trigger sits in the CAM");
    send_tick(make_tick(32'h00e21000, 64'd1, 1'b1));
    disarm(2013, tag);
    expect_ok(tag, "DISARM of a bucket neighbour");
    check(!env.model.triggers[2020].in_cam, "the drain moved the ask trigger into the freed way");
    spend(32'h00e21000, 2020, 3);

    // Random table updates right behind a hit under a nearly full table
    fill_table(90, 0);
    for (int round = 0; round < 20; round++) begin
      int trg = 16 * round + 15;
      logic [31:0] instr = 32'h00e30000 + 32'(round);
      int bank;
      int bucket;
      bit in_cam;
      arm_ok(trg, 0, instr, 64'd0, 3, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      bank   = env.model.triggers[trg].bank;
      bucket = env.model.triggers[trg].bucket;
      in_cam = env.model.triggers[trg].in_cam;
      send_tick(make_tick(instr, 64'd1));
      begin
        logic [15:0] off_tag;
        int victim = fill_ids[env.prng.range(fill_ids.size()-1)];
        disarm(victim, off_tag);
        arm(victim, 0, {8'h5c, 24'(env.prng.word())}, 1'b0, mz_pkg::COND_EQ, 64'd1, 1,
            mz_pkg::SPEC_HEADER, off_tag);
      end
      env.wait_cycles(200);
      if (env.model.triggers[trg].armed && (env.model.triggers[trg].bank != bank ||
          env.model.triggers[trg].bucket != bucket || env.model.triggers[trg].in_cam != in_cam))
        moved++;
      spend(instr, trg, 3);
    end
    progress($sformatf("%0d of 20 triggers moved while they held a reservation", moved));
    drain();
  endtask
endclass
