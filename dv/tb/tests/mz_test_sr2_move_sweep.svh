// Ticks swept over table moves of a reserved trigger

class mz_test_sr2_move_sweep extends mz_top_test;
  localparam int Sid = 3;
  localparam int Tmpl = 3;

  function new(mz_tb_env env);
    super.new(env, "sr2_move_sweep");
    watchdog_cycles = 3000000;
  endfunction

  // A table update and a tick with a chosen spacing: a negative spacing holds the update back
  task race(logic [127:0] words[$], mz_tick hit, int spacing);
    env.model.command(words);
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

  // Two more ticks, then the trigger must have reported exactly its count
  task spend(int trg, logic [31:0] instr, string what);
    logic [15:0] tag;
    for (int i = 0; i < 2; i++) begin
      env.wait_cycles(150);
      send_tick(make_tick(instr, 64'd1));
    end
    env.wait_cycles(400);
    check(fires_of(trg) == 2 && refusals_of(trg) == 0, $sformatf(
          "%s: trigger %0d fired %0d times and was refused %0d times, expected 2 fires",
          what,
          trg,
          fires_of(
              trg
          ),
          refusals_of(
              trg
          )
          ));
    disarm(trg, tag);
    env.wait_cycles(100);
  endtask

  function logic [127:0] arm_words(int trg, logic [31:0] instr, bit side, int fires,
                                   output logic [127:0] price_word, input logic [15:0] tag);
    mz_pkg::cmd_arm_w1_t w1 = '0;
    price_word = w1;
    return arm_word0(
        mz_pkg::OP_ARM, trg, Tmpl, instr, side, mz_pkg::COND_ANY, fires, mz_pkg::SPEC_HEADER, tag
    );
  endfunction

  // An instrument whose buckets in both banks are empty
  function logic [31:0] free_instrument(logic [31:0] from);
    for (int step = 0; step < 1000000; step++) begin
      logic [31:0] candidate = from + 32'(step);
      if (env.model.used_ways(
              0, env.model.bucket_of(0, candidate)
          ) == 0 && env.model.used_ways(
              1, env.model.bucket_of(1, candidate)
          ) == 0)
        return candidate;
    end
    check(1'b0, "an instrument on empty buckets");
    return from;
  endfunction

  // A fires=2 trigger in the CAM moves into a bucket way freed by a DISARM
  task drain_move(int round, int spacing);
    logic [31:0] instr = free_instrument(32'h00c40000 + 32'h100 * 32'(round));
    int base = 2400 + 10 * round;
    int trg = base + 8;
    logic [15:0] tag;
    mz_pkg::cmd_disarm_t word = '0;
    string what = $sformatf("CAM drain, tick %0d cycles after the DISARM", spacing);
    for (int i = 0; i < 8; i++)
      arm_ok(base + i, Tmpl, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_ANY);
    arm_ok(trg, Tmpl, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    check(env.model.triggers[trg].in_cam, $sformatf("%s: trigger %0d sits in the CAM", what, trg));
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_DISARM;
    word.words = 8'd1;
    word.tag = tag;
    word.trg = 12'(base + 3);
    race({word}, make_tick(instr, 64'd1), spacing);
    check(!env.model.triggers[trg].in_cam, $sformatf("%s: the drain moved trigger %0d", what, trg));
    progress(what);
    spend(trg, instr, what);
  endtask

  // Find an instrument with a bucket in one bank, not in another, and a free bucket
  function logic [31:0] instrument(logic [31:0] from, int bank, int bucket, int avoid);
    for (int step = 0; step < 1000000; step++) begin
      logic [31:0] candidate = from + 32'(step);
      int other = env.model.bucket_of(1 - bank, candidate);
      if (env.model.bucket_of(
              bank, candidate
          ) == bucket && other != avoid && env.model.used_ways(
              1 - bank, other
          ) == 0)
        return candidate;
    end
    check(1'b0, $sformatf("an instrument for bucket %0d of bank %0d", bucket, bank));
    return from;
  endfunction

  // An ARM whose buckets are full moves a fires=2 trigger to its other bucket
  task displacement(int round, int spacing);
    int base = 3000 + 20 * round;
    int trg = base;
    logic [31:0] own = 32'h00c50000 + 32'(round) * 32'h0000_1f3;
    logic [31:0] newcomer;
    logic [31:0] filler;
    logic [127:0] words[$];
    logic [127:0] price_word;
    logic [15:0] tag;
    int own_bucket;
    int newcomer_bucket;
    string what = $sformatf("ARM displacement, tick %0d cycles after the ARM", spacing);

    // Instruments on empty buckets: own and newcomer share a bank 0 bucket,
    // filler shares the newcomer's bank 1 bucket
    own = free_instrument(own);
    own_bucket = env.model.bucket_of(0, own);
    newcomer = instrument(own + 1, 0, own_bucket, env.model.bucket_of(1, own));
    newcomer_bucket = env.model.bucket_of(1, newcomer);
    filler = instrument(newcomer + 1, 1, newcomer_bucket, own_bucket);

    // The trigger first, so it takes way 0 of its bank 0 bucket, then fill around it
    arm_ok(trg, Tmpl, own, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    for (int i = 1; i <= 6; i++)
      arm_ok(base + i, Tmpl, own, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_ANY);
    for (int i = 7; i <= 14; i++)
      arm_ok(base + i, Tmpl, filler, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_ANY);
    check(
        !env.model.triggers[trg].in_cam && env.model.triggers[trg].bank == 0 &&
              env.model.triggers[trg].way == 0 && env.model.used_ways(
        0, own_bucket) == 4 && env.model.used_ways(1, newcomer_bucket) == 4, $sformatf(
        "%s: trigger %0d at bank 0 way 0 with both buckets of the newcomer full", what, trg));
    tag   = env.host.take_tag();
    words = {arm_words(base + 15, newcomer, 1'b0, 1, price_word, tag), price_word};
    race(words, make_tick(own, 64'd1), spacing);
    check(env.model.triggers[trg].bank == 1, $sformatf(
          "%s: the ARM moved trigger %0d to bank 1", what, trg));
    progress(what);
    spend(trg, own, what);
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    open_session(cfg);
    load_order(Tmpl, Sid, 64);
    for (int spacing = -20; spacing <= 20; spacing += 2) drain_move((spacing + 20) / 2, spacing);
    check(env.model.cam_used() == 0, "the CAM is empty again");
    for (int spacing = -20; spacing <= 20; spacing += 4) displacement((spacing + 20) / 4, spacing);
    drain();
    check_capture();
  endtask
endclass
