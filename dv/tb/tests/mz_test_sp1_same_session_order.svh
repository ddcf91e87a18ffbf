// Hits of one tick on one session in arming order

class mz_test_sp1_same_session_order extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "sp1_same_session_order");
    watchdog_cycles = 300000;
  endfunction

  // FIRED events of some triggers from an event index on, in event order
  function mz_event_q fired_since(int trgs[$], int from);
    mz_event_q found;
    for (int i = from; i < env.host.event_log.size(); i++) begin
      mz_event item = env.host.event_log[i];
      if (item.etype != mz_pkg::EVT_FIRED) continue;
      foreach (trgs[t]) if (int'(item.beats[0][35:24]) == trgs[t]) found.push_back(item);
    end
    return found;
  endfunction

  // Triggers of the fire frames that left after a frame count, in wire order
  function void wire_order(int from, int trgs[$], ref int order[$]);
    order.delete();
    for (int f = from; f < env.scoreboard.fire_triggers.size(); f++) begin
      foreach (trgs[t]) if (env.scoreboard.fire_triggers[f] == trgs[t]) order.push_back(trgs[t]);
    end
  endfunction

  // One tick hits the triggers, armed in the order given; frames, sequence and record
  // numbers must follow that order
  task expect_order(int sid, bit tls, int trgs[$], int lens[$], logic [31:0] instr, string label);
    logic [31:0] seq = env.model.snd_nxt_of(sid);
    longint unsigned record = env.model.sessions[sid].rec_seq;
    int from = env.host.event_log.size();
    int frames_before = env.scoreboard.fire_triggers.size();
    mz_event_q fired;
    int order[$];
    progress($sformatf("%s: tick with %0d hits on session %0d", label, trgs.size(), sid));
    send_tick(make_tick(instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, count_events(mz_pkg::EVT_FIRED) + trgs.size(), 3000);
    env.wait_cycles(600);

    fired = fired_since(trgs, from);
    check(fired.size() == trgs.size(), $sformatf(
          "%s: %0d FIRED events, expected %0d", label, fired.size(), trgs.size()));
    foreach (fired[i]) begin
      int trg = int'(fired[i].beats[0][35:24]);
      logic [31:0] got_seq = fired[i].beats[1][111:80];
      longint unsigned got_record = fired[i].beats[0][127:64];
      progress($sformatf(
               "%s: trigger %0d fired at seq 0x%08x record %0d", label, trg, got_seq, got_record));
      if (i >= trgs.size()) break;
      check(trg == trgs[i], $sformatf(
            "%s: FIRED %0d is trigger %0d, expected %0d", label, i, trg, trgs[i]));
      check(got_seq == seq, $sformatf(
            "%s: trigger %0d at seq 0x%08x, expected 0x%08x", label, trg, got_seq, seq));
      if (tls)
        check(got_record == record, $sformatf(
              "%s: trigger %0d on record %0d, expected %0d", label, trg, got_record, record));
      seq = seq + 32'(lens[i] + (tls ? 22 : 0));
      record++;
    end

    wire_order(frames_before, trgs, order);
    check(order.size() == trgs.size(), $sformatf(
          "%s: %0d fire frames matched, expected %0d", label, order.size(), trgs.size()));
    foreach (order[i])
      if (i < trgs.size())
        check(order[i] == trgs[i], $sformatf(
              "%s: frame %0d on the wire is trigger %0d, expected %0d", label, i, order[i], trgs[i]
              ));
  endtask

  // Plain session: both slots current, the second hit follows the first by a cycle
  task plain_rounds();
    mz_session_cfg cfg = new(30);
    logic [31:0] instr = 32'h00e10000;
    cfg.ts_on = 1'b1;
    cfg.peer_wnd = 16'd60000;
    cfg.peer_wscale = 0;
    open_session(cfg);
    load_order(140, 30, 120);
    load_order(141, 30, 64);
    arm_ok(1300, 140, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1301, 141, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(500);
    expect_order(30, 1'b0, '{1300, 1301}, '{120, 64}, instr, "plain, long then short");
    env.wait_cycles(500);
    expect_order(30, 1'b0, '{1300, 1301}, '{120, 64}, instr, "plain, again");

    // Short template first
    arm_ok(1302, 141, instr + 1, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1303, 140, instr + 1, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(500);
    expect_order(30, 1'b0, '{1302, 1303}, '{64, 120}, instr + 1, "plain, short then long");
  endtask

  // TLS session: the first hit's template is armed on the session just before the tick,
  // so it waits for its record's build, while the second hit's template has long been
  // fireable through a trigger on another instrument
  task tls_round(int sid, int index, int tmpl_new, int tmpl_old, int trg_base, logic [31:0] instr);
    mz_session_cfg cfg = new(sid);
    cfg.ts_on = 1'b1;
    cfg.peer_wnd = 16'd60000;
    cfg.peer_wscale = 0;
    cfg.rec_seq = 5;
    tls_session(cfg, index);
    open_session(cfg);
    load_order(tmpl_new, sid, 120);
    load_order(tmpl_old, sid, 64);
    arm_ok(trg_base, tmpl_old, instr ^ 32'h00ff0000, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
           mz_pkg::COND_ANY);
    env.wait_cycles(2000);
    arm_ok(trg_base + 1, tmpl_new, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(trg_base + 2, tmpl_old, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    expect_order(sid, 1'b1, '{trg_base + 1, trg_base + 2}, '{120, 64}, instr, $sformatf(
                 "TLS session %0d, first template just armed", sid));
  endtask

  task body();
    plain_rounds();
    tls_round(31, 3, 142, 143, 1310, 32'h00e20000);
    tls_round(32, 4, 144, 145, 1320, 32'h00e30000);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
