// Runs of short plain fires of four sessions, back to back at the formal size

class mz_test_fire_run_sessions extends mz_wire_test;
  localparam int Sessions = 4;
  localparam int FirstTrg = 0;
  localparam int TemplateLen = 1;
  localparam logic [31:0] Instr = 32'h00c7_0400;
  localparam int TicksPerBurst = 10;
  localparam int Bursts = 24;
  // Interface guide, The fire path: the head checks whose failure ends a frame at or
  // before its checksum beat
  localparam int AbortReasons[4] = '{
      mz_pkg::RSN_PEER_WINDOW,
      mz_pkg::RSN_CWND,
      mz_pkg::RSN_RING,
      mz_pkg::RSN_DESC
  };

  function new(mz_tb_env env);
    super.new(env, "fire_run_sessions");
    watchdog_cycles = 600000;
  endfunction

  function int outcomes();
    return count_events(mz_pkg::EVT_FIRED) + count_events(mz_pkg::EVT_REFUSED);
  endfunction

  function int kills();
    int count = 0;
    for (int sid = 0; sid < Sessions; sid++) count += refusals_of(FirstTrg + sid, mz_pkg::RSN_KILL);
    return count;
  endfunction

  // Refusals of a session's trigger whose frame may end before its checksum beat
  function int abort_refusals(int sid);
    int count = 0;
    foreach (AbortReasons[i]) count += refusals_of(FirstTrg + sid, AbortReasons[i]);
    return count;
  endfunction

  task burst(int index, int gap, int ack_low, int ack_high);
    int outcomes_before = outcomes();
    int kills_before = kills();
    progress($sformatf(
             "burst %0d: %0d ticks %0d cycles apart, ACKs %0d to %0d cycles after each segment",
             index,
             TicksPerBurst,
             gap,
             ack_low,
             ack_high
             ));
    for (int sid = 0; sid < Sessions; sid++) late_acks(sid, ack_low, ack_high);
    for (int i = 0; i < TicksPerBurst; i++) begin
      send_tick(make_tick(Instr, 64'(index * TicksPerBurst + i)));
      if (gap > 2) env.wait_cycles(gap - 2);
    end
    for (int i = 0; i < 6000 && outcomes() < outcomes_before + Sessions * TicksPerBurst; i++)
      env.wait_cycles(1);
    env.wait_cycles(200);
    late_acks_on = 1'b0;
    env.wait_cycles(2);
    for (int sid = 0; sid < Sessions; sid++) begin
      env.peer.suspend_acks(sid, 1'b0);
      env.peer.send_ack(env.peer.by_sid(sid));
    end
    drain();
    check(outcomes() == outcomes_before + Sessions * TicksPerBurst, $sformatf(
          "burst %0d: %0d FIRED or REFUSED events for %0d hits",
          index,
          outcomes() - outcomes_before,
          Sessions * TicksPerBurst
          ));
    progress($sformatf(
             "burst %0d: %0d FIRED, %0d REFUSED, %0d KILL, %0d frames aborted so far",
             index,
             count_events(
                 mz_pkg::EVT_FIRED
             ),
             count_events(
                 mz_pkg::EVT_REFUSED
             ),
             kills() - kills_before,
             env.mac_tx.aborted_frames
             ));
  endtask

  task body();
    int fired = 0;
    int refused = 0;
    int aborts_allowed = 0;

    // Four plain sessions with a 1-byte template each, armed in session order
    for (int sid = 0; sid < Sessions; sid++) begin
      mz_session_cfg cfg = new(sid);
      log_plain(cfg);
      open_session(cfg);
      plain_template(sid, sid, TemplateLen, 256 * sid);
    end
    for (int sid = 0; sid < Sessions; sid++)
      arm_ok(FirstTrg + sid, sid, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(500);

    // The descriptor check of a fire meets the ACKs, so the events decide the outcomes, which
    // the model holds to the ones the guide allows
    env.model.open_outcomes = 1'b1;

    // The MAC takes every beat
    env.mac_tx.pace_enable  = 1'b0;
    for (int index = 0; index < Bursts; index++) begin
      int gap = 2 + int'(env.prng.range(1, 0));
      int ack_low = 5 + int'(env.prng.range(10, 0));
      int ack_high = ack_low + int'(env.prng.range(40 - ack_low, 0));
      burst(index, gap, ack_low, ack_high);
    end

    // Every hit ended in exactly one event, never KILL, and only an allowed refusal aborted
    for (int sid = 0; sid < Sessions; sid++) begin
      int trg = FirstTrg + sid;
      fired += fires_of(trg);
      refused += refusals_of(trg);
      check(fires_of(trg) + refusals_of(trg) == Bursts * TicksPerBurst, $sformatf(
            "trigger %0d: %0d FIRED and %0d REFUSED for %0d hits",
            trg,
            fires_of(
                trg
            ),
            refusals_of(
                trg
            ),
            Bursts * TicksPerBurst
            ));
      check(fires_of(trg) == frames_of(trg), $sformatf(
            "trigger %0d: %0d FIRED events for %0d whole fire frames",
            trg,
            fires_of(
                trg
            ),
            frames_of(
                trg
            )
            ));
      aborts_allowed += abort_refusals(sid);
    end
    progress($sformatf(
             "%0d FIRED, %0d REFUSED (%0d DESC), %0d frames aborted",
             fired,
             refused,
             refusals_of(
                 FirstTrg, mz_pkg::RSN_DESC
             ) + refusals_of(
                 FirstTrg + 1, mz_pkg::RSN_DESC
             ) + refusals_of(
                 FirstTrg + 2, mz_pkg::RSN_DESC
             ) + refusals_of(
                 FirstTrg + 3, mz_pkg::RSN_DESC
             ),
             env.mac_tx.aborted_frames
             ));
    check(env.mac_tx.aborted_frames <= aborts_allowed, $sformatf(
          "%0d frames aborted, %0d refusals of a head check that may end a frame",
          env.mac_tx.aborted_frames,
          aborts_allowed
          ));
    check(kills() == 0, $sformatf(
          "no fire refused KILL with the kill switch clear, saw %0d", kills()));
    check_capture();
  endtask
endclass
