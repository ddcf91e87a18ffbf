// Trigger churn at 75% fill

class mz_test_dr10_churn extends mz_fill_test;
  function new(mz_tb_env env);
    super.new(env, "dr10_churn");
    watchdog_cycles = 4000000;
  endfunction

  task body();
    longint worst = -1;
    int operations = 0;
    mz_session_cfg cfg = new(0);
    open_session(cfg);
    load_order(0, 0, 128);
    fill_table(75, 0);

    // Each step disarms a random trigger and arms it on a new instrument
    for (int batch = 0; batch < 25; batch++) begin
      logic [127:0] burst[$];
      logic [15:0] strb[$];
      logic [1:0] resp;
      int done_before = count_events(mz_pkg::EVT_DONE);
      for (int i = 0; i < 80; i++) begin
        int trg = fill_ids[env.prng.range(fill_ids.size()-1)];
        logic [31:0] instr = {8'h5b, 24'(env.prng.word())};
        mz_pkg::cmd_disarm_t off = '0;
        mz_pkg::cmd_arm_w1_t price = '0;
        logic [127:0] arm_words[$];
        off.opcode = mz_pkg::OP_DISARM;
        off.words = 8'd1;
        off.tag = env.host.take_tag();
        off.trg = 12'(trg);
        price.price = 64'd1;
        arm_words = {
          arm_word0(
              mz_pkg::OP_ARM,
              trg,
              0,
              instr,
              1'b0,
              mz_pkg::COND_EQ,
              1,
              mz_pkg::SPEC_HEADER,
              env.host.take_tag()
          ),
          price
        };
        env.model.command({off});
        env.model.command(arm_words);
        burst.push_back(off);
        burst.push_back(arm_words[0]);
        burst.push_back(arm_words[1]);
        repeat (3) strb.push_back(16'hffff);
        operations += 2;
      end
      env.host.write_window(20'h00000, burst, strb, resp);
      wait_events(mz_pkg::EVT_DONE, done_before + 160, 20000);
      env.scoreboard.flush();
      if (batch % 5 == 4)
        progress($sformatf(
                 "%0d operations, %0d TABLE_FULL, %0d CAM entries in the model",
                 operations,
                 table_full_count(),
                 env.model.cam_used()
                 ));
    end
    check(table_full_count() == 0, $sformatf("no TABLE_FULL in %0d operations", operations));

    // Tick to wire under the churned table
    for (int i = 0; i < 4; i++) measure(16 * i + 15, 0, 32'h00f10000 + 32'(i), worst);
    // Report only a measured figure

    if (worst >= 0) $display("FIGURE churn_tick_to_wire_cycles %0d cycles limit 12", worst);
    check(worst >= 0 && worst <= 12, $sformatf("tick to wire %0d cycles against 12", worst));
    drain();
  endtask
endclass
