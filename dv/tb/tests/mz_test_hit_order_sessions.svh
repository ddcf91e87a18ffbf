// Hits of one tick on four sessions leave in arming order

class mz_test_hit_order_sessions extends mz_wire_test;
  // Two groups of four sessions, armed in ascending and in descending session order
  localparam int Sessions = 8;
  localparam int TicksPerRound = 10;
  localparam int Rounds = 18;
  localparam logic [31:0] Instr = 32'h00c1_0030;

  function new(mz_tb_env env);
    super.new(env, "hit_order_sessions");
  endfunction

  task body();
    int sids[Sessions];
    int triggers[Sessions];
    mz_frame_q frames[Sessions];
    mz_event fired[Sessions][$];
    int wire_faults = 0;
    int event_faults = 0;
    int ticks[2] = '{0, 0};
    mz_rate_hold slow_mac = new(3);

    // One session, template and trigger each, armed in session order
    for (int i = 0; i < Sessions; i++) begin
      mz_session_cfg cfg = new(30 + i);
      log_plain(cfg);
      open_session(cfg);
      plain_template(100 + i, 30 + i, 1, 60000 + 256 * i);
    end
    for (int i = 0; i < Sessions; i++) begin
      int group = i / 4;
      int member = group ? 7 - i % 4 : i;
      sids[i] = 30 + member;
      triggers[i] = 300 + i;
      arm_ok(triggers[i], 100 + member, group ? Instr + 1 : Instr, 64'd0, 255, mz_pkg::SPEC_HEADER,
             1'b1, mz_pkg::COND_ANY);
    end
    env.wait_cycles(200);

    // Rounds of ticks at different spacings, every sixth with random gaps and 30 ticks, and
    // odd rounds on the first group alone. No trigger runs out of its 255 fires.
    for (int round = 0; round < Rounds; round++) begin
      int gaps[6] = '{0, 6, 12, 20, 30, 45};
      int gap = gaps[round%6];
      int count = (round % 6 == 5) ? 3 * TicksPerRound : TicksPerRound;
      bit both = round % 2 == 0;
      // A third of the rounds each at line rate, with the MAC taking every beat at once, and
      // with the MAC taking 3 beats in 10
      env.mac_tx.pace_enable = round < 6;
      env.mac_tx.hold_policy = (round >= 12) ? slow_mac : null;
      progress($sformatf(
               "round %0d: %0d ticks on %s, %0d cycles apart, MAC %s",
               round,
               count,
               both ? "both groups" : "the first group",
               gap,
               (round < 6) ? "paced" : (round < 12) ? "unpaced" : "at 3 beats in 10"
               ));
      repeat (count) begin
        send_tick(make_tick(Instr, 64'd1));
        ticks[0]++;
        if (both) begin
          send_tick(make_tick(Instr + 1, 64'd1));
          ticks[1]++;
        end
        env.wait_cycles((round % 6 == 5) ? int'(env.prng.range(60)) : gap);
      end
      wait_events(mz_pkg::EVT_FIRED, 4 * (ticks[0] + ticks[1]), 20000);
      drain();
    end

    // Fire n of every trigger belongs to tick n
    for (int i = 0; i < Sessions; i++) begin
      frames[i] = session_frames(sids[i], 1'b1);
      fire_events(triggers[i], fired[i]);
      check(frames[i].size() == ticks[i/4] && fired[i].size() == ticks[i/4], $sformatf(
            "session %0d: %0d frames and %0d events for %0d ticks",
            sids[i],
            frames[i].size(),
            fired[i].size(),
            ticks[i/4]
            ));
    end
    for (int n = 0; n < ticks[0]; n++) begin
      for (int i = 1; i < Sessions; i++) begin
        if (i % 4 == 0) continue;
        if (frames[i].size() <= n || fired[i].size() <= n) continue;
        if (frames[i][n].first_valid_cycle < frames[i-1][n].first_valid_cycle) begin
          wire_faults++;
          progress($sformatf(
                   "tick %0d: trigger %0d left at cycle %0d, ahead of trigger %0d at %0d",
                   n,
                   triggers[i],
                   frames[i][n].first_valid_cycle,
                   triggers[i-1],
                   frames[i-1][n].first_valid_cycle
                   ));
        end
        if (fired[i][n].cycle < fired[i-1][n].cycle) begin
          event_faults++;
          progress($sformatf(
                   "tick %0d: FIRED of trigger %0d at cycle %0d, ahead of trigger %0d at %0d",
                   n,
                   triggers[i],
                   fired[i][n].cycle,
                   triggers[i-1],
                   fired[i-1][n].cycle
                   ));
        end
      end
    end
    env.mac_tx.hold_policy = null;
    check(wire_faults == 0, $sformatf("%0d hits left the port out of arming order", wire_faults));
    check(event_faults == 0, $sformatf("%0d FIRED events out of arming order", event_faults));
    check_capture();
  endtask
endclass
