// Ticks at full rate against table updates at full command rate

class mz_test_tick_update_rate extends mz_tcp_test;
  localparam int Sid = 20;
  localparam int HitTemplate = 20;
  localparam int ChurnTemplate = 21;
  localparam int Hitters = 4;
  localparam int FirstHitter = 2000;
  localparam int Churners = 40;
  localparam int FirstChurner = 2100;
  localparam int Rounds = 3;
  localparam int HitEvery = 25;
  localparam logic [31:0] HitInstr = 32'h00b0_0000;
  localparam logic [31:0] ChurnInstr = 32'h00c0_0000;
  localparam logic [31:0] MissInstr = 32'h00d0_0000;

  bit ticking;
  bit measuring;
  int holds;
  int ticks_sent;

  function new(mz_tb_env env);
    super.new(env, "tick_update_rate");
    watchdog_cycles = 600000;
  endfunction

  // Count cycles in which a tick beat is offered and held
  task watch_tready();
    virtual mz_tb_tick_if vif = env.feed.vif;
    forever begin
      @(posedge vif.clk);
      if (measuring && !vif.rst && vif.tvalid && !vif.tready) holds++;
    end
  endtask

  // Ticks back to back, one in every two cycles, a hit every HitEvery ticks
  task run_ticks();
    while (ticking) begin
      logic [31:0] instr = MissInstr + 32'(ticks_sent % 1024);
      if (ticks_sent % HitEvery == HitEvery - 1)
        instr = HitInstr + 32'((ticks_sent / HitEvery) % Hitters);
      send_tick(make_tick(instr, 64'd5));
      ticks_sent++;
    end
  endtask

  function logic [127:0] price_word(longint price);
    mz_pkg::cmd_arm_w1_t w1 = '0;
    w1.price = price;
    return w1;
  endfunction

  // ARM, MODIFY and DISARM of every churn trigger, rounds over, as one command stream
  function void churn_stream(ref logic [127:0] words[$], ref int commands);
    for (int round = 0; round < Rounds; round++) begin
      for (int i = 0; i < Churners; i++) begin
        logic [127:0] command_words[$] = '{
            arm_word0
            (
                mz_pkg::OP_ARM,
                FirstChurner
                +
                i,
                ChurnTemplate,
                ChurnInstr
                + 32'(
                i
                ),
                1'b1,
                mz_pkg::COND_LE,
                3,
                mz_pkg::SPEC_HEADER,
                env.host.take_tag
                ()
            ),
            price_word(100 + i)
        };
        env.model.command(command_words);
        words = {words, command_words};
        commands++;
      end
      for (int i = 0; i < Churners; i++) begin
        logic [127:0] command_words[$] = '{
            arm_word0
            (
                mz_pkg::OP_MODIFY,
                FirstChurner
                +
                i,
                ChurnTemplate,
                ChurnInstr
                + 32'(
                i
                ),
                1'b0,
                mz_pkg::COND_GE,
                5,
                mz_pkg::SPEC_NONE,
                env.host.take_tag
                ()
            ),
            price_word(200 + i)
        };
        env.model.command(command_words);
        words = {words, command_words};
        commands++;
      end
      for (int i = 0; i < Churners; i++) begin
        mz_pkg::cmd_disarm_t word = '0;
        logic [127:0] command_words[$];
        word.opcode = mz_pkg::OP_DISARM;
        word.words = 8'd1;
        word.tag = env.host.take_tag();
        word.trg = 12'(FirstChurner + i);
        command_words = {word};
        env.model.command(command_words);
        words = {words, command_words};
        commands++;
      end
    end
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    logic [127:0] words[$];
    int commands = 0;
    int done_before;
    int holds_before;
    int holds_after;
    int ticks_before;
    int ticks_after;
    int fires_before;
    log_plain(cfg);
    open_session(cfg);
    load_order(HitTemplate, Sid, 96);
    load_order(ChurnTemplate, Sid, 64);
    for (int i = 0; i < Hitters; i++)
      arm_ok(FirstHitter + i, HitTemplate, HitInstr + 32'(i), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    read_stat(mz_pkg::REG_STAT_BASE + 12'(4 * mz_pkg::STAT_TICK_HOLDS), holds_before);
    read_stat(12'h134, ticks_before);
    fires_before = count_events(mz_pkg::EVT_FIRED);
    fork
      watch_tready();
    join_none

    // Ticks start first, then the whole command stream goes in bursts
    ticking   = 1'b1;
    measuring = 1'b1;
    fork
      run_ticks();
    join_none
    env.wait_cycles(200);
    churn_stream(words, commands);
    env.scoreboard.flush();
    done_before = count_events(mz_pkg::EVT_DONE);
    progress($sformatf("%0d table commands in %0d words under ticks", commands, words.size()));
    for (int first = 0; first < words.size(); first += 128) begin
      logic [127:0] burst[$];
      logic [ 15:0] strb [$];
      logic [  1:0] resp;
      for (int i = first; i < first + 128 && i < words.size(); i++) begin
        burst.push_back(words[i]);
        strb.push_back(16'hffff);
      end
      env.host.write_window(20'h00000, burst, strb, resp);
      check(resp == 2'b00, "command burst accepted");
    end
    wait_events(mz_pkg::EVT_DONE, done_before + commands, 100 * commands + 5000);
    env.wait_cycles(200);
    ticking = 1'b0;
    env.wait_cycles(10);
    measuring = 1'b0;
    progress($sformatf("%0d ticks, %0d cycles with a tick held", ticks_sent, holds));

    // Hits against the model, and the counters against the stream
    env.wait_cycles(2000);
    check(count_events(mz_pkg::EVT_FIRED) - fires_before == ticks_sent / HitEvery, $sformatf(
          "%0d fires, expected %0d",
          count_events(
              mz_pkg::EVT_FIRED
          ) - fires_before,
          ticks_sent / HitEvery
          ));
    read_stat(12'h134, ticks_after);
    check(ticks_after - ticks_before == ticks_sent, $sformatf(
          "TICKS advanced by %0d, expected %0d", ticks_after - ticks_before, ticks_sent));
    read_stat(mz_pkg::REG_STAT_BASE + 12'(4 * mz_pkg::STAT_TICK_HOLDS), holds_after);
    check(holds_after - holds_before == holds, $sformatf(
          "TICK_HOLDS advanced by %0d, %0d cycles seen held", holds_after - holds_before, holds));
    check(holds == 0, $sformatf("%0d cycles with a tick held by table updates", holds));
    $display("FIGURE top_tick_update_holds %0d cycles limit 0", holds);
    drain();
    check_capture();
  endtask
endclass
