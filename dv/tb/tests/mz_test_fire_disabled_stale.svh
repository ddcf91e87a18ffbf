// Fire wait limit of a fire held while CTRL.enable is 0

class mz_test_fire_disabled_stale extends mz_wire_test;
  localparam int Sid = 0;
  localparam int Tmpl = 0;
  localparam int Trg = 0;
  localparam logic [31:0] Instr = 32'h00e6_0300;
  localparam int TemplateLen = 40;
  localparam int WaitLimit = 200;
  // Cycles from the tick's last beat to the write that sets CTRL.enable again: two spans
  // past the wait limit and one well inside it
  localparam int Spans[3] = '{1000, 300, 100};
  // Cycles from the offer of the tick's first beat to the issue of the write that clears
  // CTRL.enable, so that the fire is held before and after the frame builder takes it
  localparam int WriteOffsets[9] = '{0, 1, 2, 3, 4, 5, 6, 7, 8};
  // Interface guide, Registers: a write of CTRL.enable takes effect in the second cycle
  // after its write response
  localparam int EffectCycles = 2;
  // Interface guide, The fire path: a plain fire on an idle port has beat 0 valid in cycle 10
  // after its tick's last beat, so a clear that takes effect by then holds its frame
  localparam int PlainBeatZero = 10;
  // A hit reaches the session table 4 cycles after its tick's last beat, and a fire waits
  // from no later than that
  localparam int HitCycles = 4;
  // Tick-to-wire limit on an idle port, spec = header
  localparam int TickToWire = 12;

  int stale_cases;
  int fired_cases;

  function new(mz_tb_env env);
    super.new(env, "fire_disabled_stale");
    watchdog_cycles = 400000;
  endfunction

  // Frames on the wire, whole or aborted, whose first beat lies in a span of cycles
  function int frames_within(longint first, longint last);
    int count = 0;
    foreach (env.mac_tx.history[i])
    if (env.mac_tx.history[i].first_valid_cycle >= first &&
        env.mac_tx.history[i].first_valid_cycle <= last)
      count++;
    if (env.mac_tx.current != null && env.mac_tx.current.first_valid_cycle >= first &&
        env.mac_tx.current.first_valid_cycle <= last)
      count++;
    return count;
  endfunction

  // Outcome events of the trigger from an index of the event log on
  function void outcomes_since(int index, ref mz_event found[$]);
    found.delete();
    for (int i = index; i < env.host.event_log.size(); i++) begin
      mz_event item = env.host.event_log[i];
      if ((item.etype == mz_pkg::EVT_FIRED || item.etype == mz_pkg::EVT_REFUSED) &&
          int'(item.beats[0][35:24]) == Trg)
        found.push_back(item);
    end
  endfunction

  // First whole fire frame of the session after a cycle, or null
  function mz_frame fire_frame_after(longint after);
    mz_frame_q frames = session_frames(Sid, 1'b1, after);
    return (frames.size() > 0) ? frames[0] : null;
  endfunction

  task round(int index, int span, int offset);
    string label = $sformatf(
        "round %0d (clear %0d cycles after the first beat, span %0d)", index, offset, span
    );
    mz_tick hit = make_tick(Instr, 64'd1);
    mz_tick next = make_tick(Instr, 64'd2);
    int log_index = env.host.event_log.size();
    longint begin_cycle = mz_now();
    longint clear_issue;
    longint clear_answer;
    longint set_issue;
    longint set_answer;
    longint held_from;
    longint enabled_from;
    longint tick_cycle;
    longint latency;
    bit held;
    bit must_stale;
    bit must_fire;
    mz_event outcome[$];
    mz_frame frame;

    // Tick, and clear CTRL.enable from the cycle of its first beat on
    progress($sformatf("%s: tick, CTRL.enable cleared", label));
    fork
      send_tick(hit);
      begin
        repeat (offset) @(posedge env.ctl.clk);
        clear_issue = mz_now();
        write_reg(12'h008, 32'h0);
        clear_answer = mz_now();
      end
    join
    tick_cycle = hit.last_beat_cycle;
    held_from = clear_answer + EffectCycles;
    held = held_from <= tick_cycle + PlainBeatZero && held_from > tick_cycle - 1;
    progress($sformatf(
             "%s: tick's last beat at cycle %0d, write issued at %0d, answered at %0d, in effect from %0d (tick + %0d)",
             label,
             tick_cycle,
             clear_issue,
             clear_answer,
             held_from,
             held_from - tick_cycle
             ));
    check(held, $sformatf(
          "%s: the clear takes effect after the tick's first beat and by cycle %0d after its last beat",
          label,
          PlainBeatZero
          ));

    // Set CTRL.enable again a span after the tick
    while (mz_now() < tick_cycle + span) env.wait_cycles(1);
    outcomes_since(log_index, outcome);
    set_issue = mz_now();
    write_reg(12'h008, 32'h1);
    set_answer   = mz_now();
    enabled_from = set_answer + EffectCycles;
    progress($sformatf(
             "%s: CTRL.enable set at cycle %0d, in effect from %0d (tick + %0d), %0d outcomes before",
             label,
             set_issue,
             enabled_from,
             enabled_from - tick_cycle,
             outcome.size()
             ));

    // The guide's outcome: STALE if the fire was still held when its wait passed the limit,
    // counted from its hit at the latest; FIRED if it can reach the wire within the limit
    must_stale = enabled_from > tick_cycle + HitCycles + WaitLimit;
    must_fire  = enabled_from + TickToWire <= tick_cycle + WaitLimit;
    check(must_stale || must_fire, $sformatf("%s: the span decides the outcome", label));
    if (must_stale) begin
      mz_event refusal = null;
      check(
          outcome.size() == 1 && outcome[0].etype == mz_pkg::EVT_REFUSED, $sformatf(
          "%s: the fire was refused before CTRL.enable was set, %0d outcomes", label, outcome.size()
          ));
      if (outcome.size() > 0 && outcome[0].etype == mz_pkg::EVT_REFUSED) refusal = outcome[0];
      if (refusal != null) begin
        int reason = int'(refusal.beats[0][39:36]);
        check(reason == mz_pkg::RSN_STALE, $sformatf(
              "%s: refused with reason %0d, expected STALE", label, reason));
        check(refusal.cycle > tick_cycle + WaitLimit, $sformatf(
              "%s: refused at cycle %0d, %0d cycles after the tick, not before the limit",
              label,
              refusal.cycle,
              refusal.cycle - tick_cycle
              ));
      end
    end
    env.wait_cycles(400);
    outcomes_since(log_index, outcome);
    frame = fire_frame_after(tick_cycle);
    check(frames_within(held_from, enabled_from - 1) == 0, $sformatf(
          "%s: no frame starts from cycle %0d to %0d while CTRL.enable is 0",
          label,
          held_from,
          enabled_from - 1
          ));
    if (must_stale) begin
      stale_cases++;
      check(
          outcome.size() == 1 && outcome[0].etype == mz_pkg::EVT_REFUSED &&
                int'(outcome[0].beats[0][39:36]) == mz_pkg::RSN_STALE,
          $sformatf(
          "%s: one outcome, REFUSED with STALE; saw %0d outcomes%s",
          label,
          outcome.size(),
          (outcome.size() > 0) ? {", the first ", outcome[0].describe()} : ""
          ));
      check(frames_within(tick_cycle, mz_now()) == 0, $sformatf(
            "%s: no frame starts after the tick, saw %0d%s",
            label,
            frames_within(
                tick_cycle, mz_now()
            ),
            (frame != null) ? $sformatf(
                " (fire frame at cycle %0d, tick + %0d)",
                frame.first_valid_cycle,
                frame.first_valid_cycle - tick_cycle
            ) : ""
            ));
    end else begin
      fired_cases++;
      check(outcome.size() == 1 && outcome[0].etype == mz_pkg::EVT_FIRED, $sformatf(
            "%s: one outcome, FIRED; saw %0d outcomes%s",
            label,
            outcome.size(),
            (outcome.size() > 0) ? {", the first ", outcome[0].describe()} : ""
            ));
      check(frame != null, $sformatf("%s: the fire frame left", label));
      if (frame != null)
        check(
            frame.first_valid_cycle >= enabled_from &&
            frame.first_valid_cycle <= enabled_from + TickToWire,
            $sformatf(
            "%s: fire frame at cycle %0d, %0d cycles after CTRL.enable took effect, limit %0d",
            label,
            frame.first_valid_cycle,
            frame.first_valid_cycle - enabled_from,
            TickToWire
            ));
    end

    // A later tick fires within the tick-to-wire limit
    send_tick(next);
    env.wait_cycles(200);
    latency = latency_since(next, Sid);
    progress($sformatf("%s: later tick to wire %0d cycles", label, latency));
    check(latency >= 0 && latency <= TickToWire, $sformatf(
          "%s: later tick to wire %0d cycles, limit %0d", label, latency, TickToWire));
    outcomes_since(log_index, outcome);
    check(outcome.size() > 0 && outcome[$].etype == mz_pkg::EVT_FIRED, $sformatf(
          "%s: the later tick's fire is reported FIRED", label));
    drain();
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    int index = 0;
    stale_cases = 0;
    fired_cases = 0;
    log_plain(cfg);
    open_session(cfg);
    plain_template(Tmpl, Sid, TemplateLen, 0);
    arm_ok(Trg, Tmpl, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    write_reg(12'h048, 32'(WaitLimit));
    env.mac_tx.pace_enable = 1'b0;
    env.wait_cycles(500);

    foreach (Spans[i]) begin
      foreach (WriteOffsets[j]) begin
        round(index, Spans[i], WriteOffsets[j]);
        index++;
        env.wait_cycles(200);
      end
    end
    progress($sformatf(
             "%0d cases refused with STALE, %0d fired after the enable", stale_cases, fired_cases));
    drain();
    check_capture();
  endtask
endclass
