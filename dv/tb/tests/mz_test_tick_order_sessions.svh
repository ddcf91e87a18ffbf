// Hits of one tick on four sessions, in rounds of ten ticks

class mz_test_tick_order_sessions extends mz_top_test;
  localparam int Sessions = 4;
  localparam int Ticks = 10;
  localparam logic [31:0] Instr = 32'h00f30000;
  // Cycles between the ticks of each round
  localparam int Gaps[8] = '{0, 3, 6, 9, 12, 16, 24, 40};

  function new(mz_tb_env env);
    super.new(env, "tick_order_sessions");
    watchdog_cycles = 400000;
  endfunction

  // Places of the fires of a trigger in a list of triggers
  function void places(int list[$], int trg, ref int found[$]);
    found.delete();
    foreach (list[i]) if (list[i] == trg) found.push_back(i);
  endfunction

  // The k-th fires of the triggers come from tick k, and must appear in arming order
  function void check_order(int list[$], int triggers[Sessions], string what);
    int found[Sessions][$];
    int ticks = $size(Gaps) * Ticks;
    for (int s = 0; s < Sessions; s++) begin
      places(list, triggers[s], found[s]);
      check(
          found[s].size() == ticks, $sformatf(
          "%s: trigger %0d seen %0d times, expected %0d", what, triggers[s], found[s].size(), ticks
          ));
    end
    for (int k = 0; k < ticks; k++) begin
      for (int s = 1; s < Sessions; s++) begin
        if (k >= found[s].size() || k >= found[s-1].size()) continue;
        check(found[s-1][k] < found[s][k], $sformatf(
              "%s: tick %0d, trigger %0d (armed %0d) at place %0d ahead of trigger %0d at place %0d",
              what,
              k,
              triggers[s],
              s,
              found[s][k],
              triggers[s-1],
              found[s-1][k]
              ));
      end
    end
  endfunction

  task body();
    int triggers[Sessions];
    int fired[$];
    mz_bytes_t body;
    mz_patch_cfg none[$];
    logic [15:0] tag;

    // One 1-byte template and one trigger a session, armed in session order
    body.push_back(8'h5a);
    for (int s = 0; s < Sessions; s++) begin
      mz_session_cfg cfg = new(s);
      open_session(cfg);
      template_load(s, s, body, none, 256 * s, tag);
      expect_ok(tag, $sformatf("TMPL_LOAD of template %0d", s));
    end
    for (int s = 0; s < Sessions; s++) begin
      triggers[s] = 40 - 7 * s;
      arm_ok(triggers[s], s, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    end
    env.wait_cycles(200);

    foreach (Gaps[round]) begin
      progress($sformatf(
               "%0d ticks %0d cycles apart hitting %0d sessions", Ticks, Gaps[round], Sessions));
      for (int k = 0; k < Ticks; k++) begin
        send_tick(make_tick(Instr, 64'd1));
        env.wait_cycles(Gaps[round]);
      end
      wait_events(mz_pkg::EVT_FIRED, (round + 1) * Sessions * Ticks, 20000);
      drain();
    end

    foreach (env.host.event_log[i]) begin
      if (env.host.event_log[i].etype == mz_pkg::EVT_FIRED)
        fired.push_back(int'(env.host.event_log[i].beats[0][35:24]));
    end
    progress("FIRED events in arming order within each tick");
    check_order(fired, triggers, "FIRED events");
    progress("frames in arming order within each tick");
    check_order(env.scoreboard.fire_triggers, triggers, "frames");
    check_capture();
  endtask
endclass
