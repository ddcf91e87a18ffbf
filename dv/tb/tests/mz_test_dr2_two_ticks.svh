// Two close ticks on single-fire triggers

class mz_test_dr2_two_ticks extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dr2_two_ticks");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(4);
    open_session(cfg);
    load_order(90, 4, 64);

    // Back-to-back ticks are two cycles apart, the fastest the feed allows
    for (int round = 0; round < 4; round++) begin
      logic [31:0] instr = 32'h00d20000 + 32'(round);
      arm_ok(400 + 2 * round, 90, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      arm_ok(401 + 2 * round, 90, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      send_tick(make_tick(instr, 64'd1));
      send_tick(make_tick(instr, 64'd2));
      env.wait_cycles(400);
      check(fires_of(400 + 2 * round) == 1 && fires_of(401 + 2 * round) == 1, $sformatf(
            "round %0d: each trigger fired once", round));
    end

    // DISARM of the younger trigger between the two ticks, swept over the spacing
    env.model_ticks = 1'b0;
    for (int spacing = -20; spacing < 20; spacing++) begin
      logic [31:0] instr = 32'h00d21020 + 32'(spacing);
      int first = 540 + 2 * spacing;
      logic [15:0] tag;
      logic [7:0] status;
      logic [63:0] detail;
      mz_pkg::cmd_disarm_t word = '0;
      mz_tick tick_a = make_tick(instr, 64'd1);
      mz_tick tick_b = make_tick(instr, 64'd2);
      arm_ok(first, 90, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      arm_ok(first + 1, 90, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      tag = env.host.take_tag();
      word.opcode = mz_pkg::OP_DISARM;
      word.words = 8'd1;
      word.tag = tag;
      word.trg = 12'(first + 1);
      fork
        begin
          if (spacing < 0) env.wait_cycles(-spacing);
          env.host.command({word});
        end
        begin
          if (spacing > 0) env.wait_cycles(spacing);
          send_tick(tick_a);
          send_tick(tick_b);
        end
      join
      done_status(tag, status, detail);
      env.wait_cycles(400);
      if (status == 8'h00 && detail[1:0] == 2'd0) begin
        env.model.command({word});
        env.model.tick(tick_a);
        env.model.tick(tick_b);
        check(fires_of(first + 1) == 0, $sformatf("DISARM of %0d won, yet it fired", first + 1));
      end else begin
        env.model.tick(tick_a);
        env.model.tick(tick_b);
        env.scoreboard.flush();
        env.model.expect_done(word, status, '0, '0, "DISARM after the hit");
        check(fires_of(first + 1) == 1, $sformatf("DISARM of %0d lost and it fired once", first + 1
              ));
      end
      check(fires_of(first) == 1, $sformatf("trigger %0d fired once", first));
      env.scoreboard.flush();
    end
    drain();
    check_capture();
  endtask
endclass
