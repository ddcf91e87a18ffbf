// Hits in arming order

class mz_test_fire_order extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "fire_order");
  endfunction

  task body();
    int order[4] = '{9, 2, 30, 5};
    int seen [$];
    for (int sid = 0; sid < 4; sid++) begin
      mz_session_cfg cfg = new(sid);
      open_session(cfg);
      load_order(sid, sid, 120 + 16 * sid);
    end

    // Arm IDs out of numeric order so that only the stamps give the order
    foreach (order[i])
      arm_ok(order[i], i, 32'h00c0ffee, 64'd100, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_GE);
    progress("tick hitting four triggers");
    send_tick(make_tick(32'h00c0ffee, 64'd250, 1'b0));
    wait_events(mz_pkg::EVT_FIRED, 4, 2000);
    foreach (env.host.event_log[i]) begin
      if (env.host.event_log[i].etype == mz_pkg::EVT_FIRED)
        seen.push_back(int'(env.host.event_log[i].beats[0][35:24]));
    end
    foreach (order[i])
      check(i < seen.size() && seen[i] == order[i], $sformatf("fire %0d is trigger %0d", i, order[i]
            ));
    foreach (order[i])
      check(i < env.scoreboard.fire_triggers.size() && env.scoreboard.fire_triggers[i] == order[i],
            $sformatf("frame %0d on the wire is trigger %0d", i, order[i]));

    // The triggers are spent
    send_tick(make_tick(32'h00c0ffee, 64'd250, 1'b0));
    env.wait_cycles(200);
    check(count_events(mz_pkg::EVT_FIRED) == 4, "no fire after the count is spent");
    drain();
    check_capture();
  endtask
endclass
