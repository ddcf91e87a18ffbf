// Two hits on one session

class mz_test_dr1_second_fire extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dr1_second_fire");
    watchdog_cycles = 300000;
  endfunction

  task run_session(int sid, bit tls, int trg_base, int tmpl_base);
    mz_session_cfg cfg = new(sid);
    logic [31:0] instr = 32'h00d10000 + 32'(sid);
    logic [31:0] seq_before;
    int fired_before;
    cfg.ts_on = 1'b1;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd300;
    cfg.rec_seq = 0;
    if (tls) tls_session(cfg, sid % 8);
    open_session(cfg);
    load_order(tmpl_base, sid, 256);
    load_order(tmpl_base + 1, sid, 120);
    arm_ok(trg_base, tmpl_base, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(trg_base + 1, tmpl_base + 1, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1,
           mz_pkg::COND_ANY);

    // The older trigger's 256 bytes do not fit 300 bytes less nothing in flight plus TLS,
    // so it aborts and the younger one leaves on the same numbers
    seq_before   = env.model.snd_nxt_of(sid);
    fired_before = count_events(mz_pkg::EVT_FIRED);
    progress($sformatf(
             "session %0d (%s): first hit refused by the window", sid, tls ? "TLS" : "plain"));
    env.peer.set_window(sid, tls ? 260 : 200);
    env.wait_cycles(100);
    send_tick(make_tick(instr, 64'd1));
    env.wait_cycles(400);
    check(refusals_of(trg_base, 0) == 1, "older hit refused with PEER_WINDOW");
    check(fires_of(trg_base + 1) == 1, "younger hit fired");
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg_base + 1)
        check(item.beats[1][111:80] == seq_before,
              "second frame took the first frame's sequence number");
    end

    // Both fit now: numbers advance once for each
    progress("both hits sent");
    env.peer.set_window(sid, 60000);
    env.wait_cycles(100);
    arm_ok(trg_base + 2, tmpl_base, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    send_tick(make_tick(instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, fired_before + 3, 3000);
  endtask

  task body();
    run_session(1, 1'b0, 300, 60);
    run_session(2, 1'b1, 310, 70);
    run_session(3, 1'b1, 320, 80);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
