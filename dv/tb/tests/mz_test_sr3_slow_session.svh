// Fires behind a slow session do not hold other sessions

class mz_test_sr3_slow_session extends mz_race_test;
  localparam int Slow = 40;
  localparam int Fast = 41;
  localparam int Shut = 42;
  localparam int WaitLimit = 300;
  localparam int SlowTicks = 24;
  localparam int HitsPerTick = 8;
  localparam int Queue = 4;
  localparam logic [31:0] FastInstr = 32'h00b10041;

  function new(mz_tb_env env);
    super.new(env, "sr3_slow_session");
    watchdog_cycles = 800000;
  endfunction

  logic [31:0] slow_instrs[SlowTicks];

  function logic [31:0] slow_instr(int index);
    return slow_instrs[index];
  endfunction

  // Instruments whose buckets are free, so eight triggers fill them exactly
  function void pick_instruments();
    logic [31:0] candidate = 32'h00b20000;
    foreach (slow_instrs[i]) begin
      bit taken;
      do begin
        candidate++;
        taken = env.model.used_ways(0, env.model.bucket_of(0, candidate)) != 0 ||
            env.model.used_ways(1, env.model.bucket_of(1, candidate)) != 0;
        for (int j = 0; j < i; j++)
        if (env.model.bucket_of(
                0, candidate
            ) == env.model.bucket_of(
                0, slow_instrs[j]
            ) || env.model.bucket_of(
                1, candidate
            ) == env.model.bucket_of(
                1, slow_instrs[j]
            ))
          taken = 1'b1;
      end while (taken);
      slow_instrs[i] = candidate;
    end
  endfunction

  function int slow_trg(int index, int hit);
    return 2000 + HitsPerTick * index + hit;
  endfunction

  // Outcome of a trigger's only fire
  function mz_event outcome_of(int trg);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if ((item.etype == mz_pkg::EVT_FIRED || item.etype == mz_pkg::EVT_REFUSED) &&
          int'(item.beats[0][35:24]) == trg)
        return item;
    end
    return null;
  endfunction

  // Reserve a hit in the model and expect the refusal the engine reported
  function void replay_refusal(int trg, int reason, mz_tick hit);
    mz_model_trigger trigger = env.model.triggers[trg];
    trigger.fires--;
    trigger.outstanding++;
    env.model.templates[trigger.tmpl].users++;
    if (trigger.fires == 0) begin
      trigger.armed = 1'b0;
      env.model.templates[trigger.tmpl].users--;
      env.model.unplace(trg);
    end
    env.model.expect_refused(trg, trigger.sid, trigger.tmpl, reason, $sformatf(
                             "trigger %0d on %s", trg, hit.describe()));
  endfunction

  // A fire behind a message that the window holds is refused at once
  task blocked_by_window();
    logic [15:0] tag;
    mz_tick hits[2];
    progress("fires behind a message held by the peer window");
    env.peer.suspend_acks(Shut, 1'b1);
    send_message(Shut, 0, 5000, 1, tag);
    env.wait_cycles(2000);
    hits[0] = make_tick(32'h00b30042, 64'd1);
    hits[1] = make_tick(32'h00b30142, 64'd1);
    foreach (hits[i]) begin
      mz_event outcome;
      longint  start = mz_now();
      send_tick(hits[i]);
      env.model.tick(hits[i]);
      wait_outcome(3200 + i, start, outcome, 500);
      if (outcome == null) continue;
      progress($sformatf(
               "spec=%s: %s %0d cycles after the tick",
               i ? "none" : "header",
               outcome.describe(),
               outcome.cycle - hits[i].last_beat_cycle
               ));
      check(
          outcome.etype == mz_pkg::EVT_REFUSED &&
                outcome.beats[0][39:36] == mz_pkg::RSN_PEER_WINDOW,
          "REFUSED with PEER_WINDOW");
      check(outcome.cycle - hits[i].last_beat_cycle < 100, "refused at once, not after a wait");
      settle_refused_frame(Shut, hits[i].last_beat_cycle);
      env.scoreboard.flush();
    end
    env.peer.suspend_acks(Shut, 1'b0);
    env.peer.send_ack(env.peer.by_sid(Shut));
    expect_ok(tag, "HOST_SEND once the window opens");
  endtask

  task body();
    mz_session_cfg slow = new(Slow);
    mz_session_cfg fast = new(Fast);
    mz_session_cfg shut = new(Shut);
    mz_tick slow_hits[SlowTicks];
    mz_tick fast_hits[SlowTicks];
    logic [15:0] tag;
    longint worst_accept = 0;
    longint worst_fast = -1;
    int stale = 0;
    int full = 0;
    open_session(slow);
    open_session(fast);
    shut.peer_wscale = 0;
    shut.peer_wnd = 16'd3000;
    shut.mss = 1000;
    open_session(shut);
    load_order(40, Slow, 100);
    load_order(41, Fast, 100);
    load_order(42, Shut, 100);
    pick_instruments();
    for (int index = 0; index < SlowTicks; index++)
      for (int hit = 0; hit < HitsPerTick; hit++)
        arm_ok(slow_trg(index, hit), 40, slow_instr(index), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
               mz_pkg::COND_ANY);
    arm_ok(3100, 41, FastInstr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(3200, 42, 32'h00b30042, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(3201, 42, 32'h00b30142, 64'd0, 1, mz_pkg::SPEC_NONE, 1'b1, mz_pkg::COND_ANY);
    env.model_ticks = 1'b0;
    blocked_by_window();

    // A long message keeps the slow session's fires waiting; ticks alternate between sessions
    progress($sformatf(
             "%0d ticks of %0d hits each behind a 60,000-byte message, wait limit %0d",
             SlowTicks,
             HitsPerTick,
             WaitLimit
             ));
    write_reg(12'h048, WaitLimit);
    send_message(Slow, 0, 60000, 2, tag);
    for (int i = 0; i < 5000 && env.peer.by_sid(Slow).whole_segments == 0; i++) env.wait_cycles(1);
    for (int index = 0; index < SlowTicks; index++) begin
      longint offered;
      slow_hits[index] = make_tick(slow_instr(index), 64'd1);
      fast_hits[index] = make_tick(FastInstr, 64'd1);
      offered = mz_now();
      send_tick(slow_hits[index]);
      if (slow_hits[index].last_beat_cycle - offered > worst_accept)
        worst_accept = slow_hits[index].last_beat_cycle - offered;
      env.wait_cycles(10);
      offered = mz_now();
      send_tick(fast_hits[index]);
      env.model.tick(fast_hits[index]);
      if (fast_hits[index].last_beat_cycle - offered > worst_accept)
        worst_accept = fast_hits[index].last_beat_cycle - offered;
      env.wait_cycles(90);
    end
    env.wait_cycles(2 * WaitLimit + 500);
    progress($sformatf("longest tick acceptance %0d cycles", worst_accept));
    check(worst_accept <= 40, $sformatf(
          "no tick held behind the slow session, longest acceptance %0d cycles", worst_accept));

    // Each slow hit is queued and goes stale, or finds the queue full and is refused before
    // any queued fire could go stale; a queue of four takes at most four hits of one tick
    for (int index = 0; index < SlowTicks; index++) begin
      longint at = slow_hits[index].last_beat_cycle;
      int queued = 0;
      for (int hit = 0; hit < HitsPerTick; hit++) begin
        mz_event outcome = outcome_of(slow_trg(index, hit));
        check(outcome != null && outcome.etype == mz_pkg::EVT_REFUSED, $sformatf(
              "slow hit %0d.%0d refused", index, hit));
        if (outcome == null || outcome.etype != mz_pkg::EVT_REFUSED) continue;
        if (outcome.beats[0][39:36] == mz_pkg::RSN_STALE) begin
          stale++;
          queued++;
          check(outcome.cycle - at >= WaitLimit && outcome.cycle - at <= WaitLimit + 300, $sformatf(
                "slow hit %0d.%0d STALE %0d cycles after its tick, limit %0d",
                index,
                hit,
                outcome.cycle - at,
                WaitLimit
                ));
        end else begin
          full++;
          check(outcome.beats[0][39:36] == mz_pkg::RSN_QUEUE_FULL, $sformatf(
                "slow hit %0d.%0d refused with reason %0d", index, hit, outcome.beats[0][39:36]));
          check(outcome.cycle - at < WaitLimit, $sformatf(
                "slow hit %0d.%0d refused %0d cycles after its tick, before any wait could end",
                index,
                hit,
                outcome.cycle - at
                ));
        end
        replay_refusal(slow_trg(index, hit), int'(outcome.beats[0][39:36]), slow_hits[index]);
      end
      check(queued <= Queue, $sformatf(
            "slow tick %0d: %0d hits queued, at most %0d", index, queued, Queue));
    end
    env.scoreboard.flush();
    progress($sformatf("slow session: %0d STALE, %0d QUEUE_FULL", stale, full));
    check(stale > 0 && full > 0, "both STALE and QUEUE_FULL were seen");

    // The fast session's fires go at the next frame boundary
    foreach (fast_hits[index]) begin
      mz_frame_q frames = frames_since(Fast, fast_hits[index].last_beat_cycle);
      longint bound = fast_hits[index].last_beat_cycle + 12;
      check(frames.size() > 0, $sformatf("fast hit %0d sent a frame", index));
      if (frames.size() == 0) continue;
      foreach (env.mac_tx.history[i]) begin
        mz_frame other = env.mac_tx.history[i];
        if (other.first_valid_cycle < frames[0].first_valid_cycle &&
            other.last_beat_cycle + 3 > bound)
          bound = other.last_beat_cycle + 3;
      end
      if (frames[0].first_valid_cycle - fast_hits[index].last_beat_cycle > worst_fast)
        worst_fast = frames[0].first_valid_cycle - fast_hits[index].last_beat_cycle;
      check(frames[0].first_valid_cycle <= bound, $sformatf(
            "fast hit %0d: frame %0d cycles after the tick, bound %0d",
            index,
            frames[0].first_valid_cycle - fast_hits[index].last_beat_cycle,
            bound - fast_hits[index].last_beat_cycle
            ));
    end
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_REFUSED && int'(item.beats[0][35:24]) == 3100)
        progress($sformatf(
                 "fast session: %s at cycle %0d, first fast tick at %0d",
                 item.describe(),
                 item.cycle,
                 fast_hits[0].last_beat_cycle
                 ));
    end
    progress($sformatf(
             "fast session: longest tick to frame %0d cycles, %0d of %0d hits FIRED",
             worst_fast,
             fires_of(
                 3100
             ),
             SlowTicks
             ));
    check(fires_of(3100) == SlowTicks, $sformatf(
          "every fast hit FIRED, saw %0d FIRED and %0d STALE of %0d",
          fires_of(
              3100
          ),
          refusals_of(
              3100, mz_pkg::RSN_STALE
          ),
          SlowTicks
          ));
    begin
      mz_event done;
      wait_done(tag, done, 40000);
      check(done != null && done.beats[0][47:40] == mz_pkg::ST_OK,
            "60,000-byte HOST_SEND completes");
    end
    drain();
    check_capture();
  endtask
endclass
