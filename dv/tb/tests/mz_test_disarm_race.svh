// DISARM and MODIFY against a tick

class mz_test_disarm_race extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "disarm_race");
    watchdog_cycles = 400000;
  endfunction

  // Send a command and a tick with a chosen spacing: a negative spacing holds the command back
  task race(logic [127:0] words[$], mz_tick hit, int spacing);
    fork
      begin
        if (spacing < 0) env.wait_cycles(-spacing);
        env.host.command(words);
      end
      begin
        if (spacing > 0) env.wait_cycles(spacing);
        send_tick(hit);
      end
    join
  endtask

  task body();
    mz_session_cfg cfg = new(2);
    int won = 0;
    int lost = 0;
    int modified = 0;
    int spent = 0;
    open_session(cfg);
    load_order(3, 2, 96);

    // The model learns each outcome from the engine, so ticks are sequenced here
    env.model_ticks = 1'b0;
    for (int spacing = -24; spacing < 24; spacing++) begin
      int trg = 124 + spacing;
      logic [15:0] tag;
      logic [7:0] status;
      logic [63:0] detail;
      mz_pkg::cmd_disarm_t word = '0;
      mz_tick hit = make_tick(32'h00d15a40 + 32'(spacing), 64'd10);
      arm_ok(trg, 3, hit.instr, 64'd10, 1);
      tag = env.host.take_tag();
      word.opcode = mz_pkg::OP_DISARM;
      word.words = 8'd1;
      word.tag = tag;
      word.trg = 12'(trg);
      race({word}, hit, spacing);
      done_status(tag, status, detail);
      env.wait_cycles(300);

      // Replay both in the order the engine reports
      if (status == 8'h00 && detail[1:0] == 2'd0) begin
        won++;
        env.model.command({word});
        env.model.tick(hit);
        check(fires_of(trg) == 0, $sformatf("DISARM of trigger %0d won, yet it fired", trg));
      end else begin
        lost++;
        env.model.tick(hit);
        env.scoreboard.flush();
        // Legal outcomes after the hit are checked here, not predicted
        env.model.expect_done(word, status, '0, '0, "DISARM after the hit");
        check(fires_of(trg) + refusals_of(trg) == 1, $sformatf(
              "DISARM of trigger %0d lost (status 0x%02x, outcome %0d) and it reported %0d fires",
              trg,
              status,
              detail[1:0],
              fires_of(
                  trg
              ) + refusals_of(
                  trg
              )
              ));
        check(status == 8'h06 || (status == 8'h00 && detail[1:0] != 2'd0), $sformatf(
              "DISARM of trigger %0d after the hit: status 0x%02x outcome %0d",
              trg,
              status,
              detail[1:0]
              ));
      end
      env.scoreboard.flush();
    end
    progress($sformatf("DISARM won %0d times and lost %0d times", won, lost));
    check(won > 0 && lost > 0, "both outcomes of DISARM against a tick were seen");

    // MODIFY moves the price away from the tick
    for (int spacing = -24; spacing < 24; spacing++) begin
      int trg = 224 + spacing;
      logic [15:0] tag;
      logic [7:0] status;
      logic [63:0] detail;
      logic [127:0] words[$];
      mz_pkg::cmd_arm_w1_t price_word = '0;
      mz_tick hit = make_tick(32'h00e0d040 + 32'(spacing), 64'd10);
      arm_ok(trg, 3, hit.instr, 64'd10, 1);
      tag = env.host.take_tag();
      price_word.price = 64'd5;
      words = {
        arm_word0(
            mz_pkg::OP_MODIFY, trg, 3, hit.instr, 1'b1, mz_pkg::COND_LE, 1, mz_pkg::SPEC_HEADER, tag
        ),
        price_word
      };
      race(words, hit, spacing);
      done_status(tag, status, detail);
      env.wait_cycles(300);
      if (status == 8'h00) begin
        modified++;
        env.model.command(words);
        env.model.tick(hit);
        check(fires_of(trg) == 0, $sformatf("MODIFY of trigger %0d went first, yet it fired", trg));
        disarm(trg, tag);
        expect_ok(tag, "DISARM after MODIFY");
      end else begin
        spent++;
        env.model.tick(hit);
        env.scoreboard.flush();
        env.model.expect_done(words[0], status, '0, '0, "MODIFY after the hit");
        check(status == 8'h06, $sformatf(
              "MODIFY after the last fire was reserved: status 0x%02x", status));
        check(fires_of(trg) == 1, $sformatf("trigger %0d fired once before MODIFY", trg));
      end
      env.scoreboard.flush();
    end
    progress($sformatf("MODIFY went first %0d times and after the hit %0d times", modified, spent));
    check(modified > 0 && spent > 0, "both orders of MODIFY against a tick were seen");
    drain();
    check_capture();
  endtask
endclass
