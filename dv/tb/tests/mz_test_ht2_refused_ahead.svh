// A tick behind a tick whose hits were all refused

class mz_test_ht2_refused_ahead extends mz_top_test;
  localparam int HitsAhead = 6;

  function new(mz_tb_env env);
    super.new(env, "ht2_refused_ahead");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg killed = new(30);
    mz_session_cfg limited = new(31);
    mz_session_cfg plain = new(32);
    mz_session_cfg secure = new(33);
    logic [31:0] killed_instr = 32'h00e70000;
    logic [31:0] limited_instr = 32'h00e70100;
    logic [31:0] plain_instr = 32'h00e70200;
    logic [31:0] secure_instr = 32'h00e70300;
    longint worst = -1;
    int rounds = 0;
    int refused_before;

    // Two sessions whose hits are refused, a plain and a TLS one that fire
    limited.rate_burst  = 1;
    limited.rate_period = 16'hffff;
    open_session(killed);
    open_session(limited);
    open_session(plain);
    secure.ts_on   = 1'b1;
    secure.rec_seq = 0;
    tls_session(secure, 6);
    open_session(secure);
    load_order(170, 30, 96);
    load_order(171, 31, 96);
    load_order(172, 32, 128);
    load_order(173, 33, 128);
    for (int i = 0; i < HitsAhead; i++) begin
      arm_ok(920 + i, 170, killed_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      arm_ok(930 + i, 171, limited_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    end
    arm_ok(926, 170, killed_instr + 1, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(940, 172, plain_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(941, 173, secure_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Kill one session, and spend the rate bucket of the other
    write_reg(12'h010, 32'h1 << 30);
    env.wait_cycles(8);
    send_tick(make_tick(limited_instr, 64'd1));
    env.wait_cycles(600);
    check(fires_of(930) == 1, $sformatf("the bucket's one fire left, saw %0d", fires_of(930)));
    check(refusals_of(931, 3) == 1, "the rest of the tick refused with RATE");
    env.wait_cycles(2000);

    // Tick to wire with no tick ahead
    for (int target = 0; target < 2; target++) begin
      mz_tick hit = make_tick((target == 0) ? plain_instr : secure_instr, 64'd1);
      send_tick(hit);
      env.wait_cycles(600);
      progress($sformatf(
               "no tick ahead, session %0d: tick to wire %0d cycles",
               32 + target,
               latency_since(
                   hit, 32 + target
               )
               ));
      rounds++;
      env.wait_cycles(600);
    end

    // Ticks 2, 4 and 6 cycles apart, the first refused whole (six hits killed, six over the
    // rate or one killed), the second on another session
    for (int cause = 0; cause < 3; cause++) begin
      for (int spacing = 2; spacing <= 6; spacing += 2) begin
        for (int target = 0; target < 2; target++) begin
          mz_tick ahead = make_tick(
              (cause == 0) ? killed_instr : (cause == 1) ? limited_instr : killed_instr + 1, 64'd1
          );
          mz_tick hit = make_tick((target == 0) ? plain_instr : secure_instr, 64'd1);
          int sid = (target == 0) ? 32 : 33;
          int first = (cause == 0) ? 920 : (cause == 1) ? 930 : 926;
          int reason = (cause == 1) ? 3 : 4;
          int hits = (cause == 2) ? 1 : HitsAhead;
          longint latency;
          refused_before = 0;
          for (int i = 0; i < hits; i++) refused_before += refusals_of(first + i, reason);
          send_tick(ahead);
          env.wait_cycles(spacing - 2);
          send_tick(hit);
          env.wait_cycles(600);
          latency = latency_since(hit, sid);
          begin
            int refused = -refused_before;
            for (int i = 0; i < hits; i++) refused += refusals_of(first + i, reason);
            check(refused == hits, $sformatf(
                  "%0d hits ahead refused with reason %0d, saw %0d", hits, reason, refused));
          end
          check(hit.last_beat_cycle - ahead.last_beat_cycle == spacing, $sformatf(
                "ticks %0d cycles apart, saw %0d",
                spacing,
                hit.last_beat_cycle - ahead.last_beat_cycle
                ));
          progress($sformatf(
                   "%0d hits ahead refused by %s, ticks %0d cycles apart, session %0d: tick to wire %0d cycles",
                   hits,
                   (cause == 1) ? "rate" : "kill",
                   spacing,
                   sid,
                   latency
                   ));
          check(latency >= 0, $sformatf("session %0d fired", sid));
          if (latency > worst) worst = latency;
          rounds++;
          env.wait_cycles(600);
        end
      end
    end
    check(fires_of(940) + fires_of(941) == rounds, $sformatf(
          "%0d fires behind refused ticks, saw %0d", rounds, fires_of(940) + fires_of(941)));
    for (int i = 0; i <= HitsAhead; i++)
      check(fires_of(920 + i) == 0, $sformatf("no fire of killed trigger %0d", 920 + i));
    if (worst >= 0) $display("FIGURE refused_ahead_tick_to_wire_cycles %0d cycles limit 12", worst);
    // The tick-to-wire target of the guide, The fire path
    check(worst >= 0 && worst <= 12, $sformatf("tick to wire %0d cycles against 12", worst));
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
