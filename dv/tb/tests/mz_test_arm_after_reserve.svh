// ARM placed behind a tick that exhausted the residents of its buckets

class mz_test_arm_after_reserve extends mz_top_test;
  localparam int Sid = 11;
  localparam int Tmpl = 23;
  localparam int FirstTrg = 420;
  // Ticks ahead of the hit and behind it, at the full tick rate
  localparam int TicksAhead = 24;
  localparam int TicksBehind = 16;
  localparam int FirstLead = 44;
  localparam int LastLead = -6;
  localparam int LeadStep = 2;

  int after_tick;
  int before_tick;

  function new(mz_tb_env env);
    super.new(env, "arm_after_reserve");
    watchdog_cycles = 400000;
  endfunction

  // ARM words of a fires=1 trigger on any price
  function void arm_words(int trg, logic [31:0] instr, output logic [127:0] words[$],
                          output logic [15:0] tag);
    mz_pkg::cmd_arm_w1_t w1 = '0;
    tag = env.host.take_tag();
    words = {
      arm_word0(
          mz_pkg::OP_ARM, trg, Tmpl, instr, 1'b1, mz_pkg::COND_ANY, 1, mz_pkg::SPEC_HEADER, tag
      ),
      w1
    };
  endfunction

  // Post the third ARM a number of cycles ahead of the hit; negative posts it behind
  task trial(int index, int lead);
    logic [31:0] instr = 32'h3a00_0100 + 32'(index) * 32'h0001_0003;
    int first = FirstTrg + 3 * index;
    int third = first + 2;
    mz_tick hit = make_tick(instr, 64'd9);
    mz_tick others[$];
    logic [127:0] words[$];
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
    logic [15:0] expected_place;
    bit third_hit;

    // Two residents, bank 0 way 0 and bank 1 way 0
    arm_ok(first, Tmpl, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(first + 1, Tmpl, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    check(
        !env.model.triggers[first].in_cam && env.model.triggers[first].bank == 0 &&
              !env.model.triggers[first+1].in_cam && env.model.triggers[first+1].bank == 1,
        "the two residents sit in bank 0 and bank 1");
    env.wait_cycles(100);
    arm_words(third, instr, words, tag);

    // Ticks at the full rate, and the ARM posted beside them; the model is told afterwards
    // in the order that the wire shows
    env.model_ticks = 1'b0;
    for (int i = 0; i < TicksAhead + TicksBehind; i++)
      others.push_back(make_tick(32'h7e00_0000 + 32'(i), 64'd1));
    fork
      begin
        for (int i = 0; i < TicksAhead; i++) send_tick(others[i]);
        send_tick(hit);
        for (int i = TicksAhead; i < TicksAhead + TicksBehind; i++) send_tick(others[i]);
      end
      begin
        env.wait_cycles(2 * TicksAhead - lead);
        env.host.command(words);
      end
    join
    env.wait_cycles(400);
    third_hit = (fires_of(third) + refusals_of(third)) > 0;
    if (third_hit) begin
      env.model.command(words);
      env.model.tick(hit);
      before_tick++;
    end else begin
      env.model.tick(hit);
      env.model.command(words);
      after_tick++;
    end
    env.model_ticks = 1'b1;
    env.scoreboard.flush();
    expected_place = 16'(env.model.place_code(third));
    done_status(tag, status, detail);
    progress($sformatf(
             "ARM posted %0d cycles ahead of the hit: entered %s it, place 0x%03x, expected 0x%03x",
             lead,
             third_hit ? "before" : "after",
             detail[15:0],
             expected_place
             ));
    check(status == 8'h00, $sformatf("ARM of trigger %0d completed with 0x%02x", third, status));
    check(detail[15:0] == expected_place, $sformatf(
          "ARM that entered %s the tick placed at 0x%03x, expected 0x%03x",
          third_hit ? "before" : "after",
          detail[15:0],
          expected_place
          ));
    check(fires_of(first) == 1 && fires_of(first + 1) == 1, $sformatf(
          "both residents fired once, saw %0d and %0d", fires_of(first), fires_of(first + 1)));

    // Clear the third trigger for the next trial
    if (!third_hit) begin
      disarm(third, tag);
      expect_ok(tag, $sformatf("DISARM of trigger %0d", third));
    end
    env.wait_cycles(100);
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    int index = 0;
    cfg.cwnd_floor = 200;
    open_session(cfg);
    load_order(Tmpl, Sid, 80);
    env.model.place_settled = 1'b1;
    after_tick = 0;
    before_tick = 0;
    for (int lead = FirstLead; lead >= LastLead; lead -= LeadStep) begin
      trial(index, lead);
      index++;
    end
    progress($sformatf("%0d ARMs entered after the hit, %0d before it", after_tick, before_tick));
    check(after_tick > 0, "at least one ARM entered after the hit");
    drain();
    check_capture();
  endtask
endclass
