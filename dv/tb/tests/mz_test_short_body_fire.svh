// Fires of short bodies on an idle port, every mode and header layout

class mz_test_short_body_fire extends mz_top_test;
  longint worst_latency = -1;

  function new(mz_tb_env env);
    super.new(env, "short_body_fire");
    watchdog_cycles = 600000;
  endfunction

  task run_session(int sid, int index, bit vlan, bit ts, int base);
    mz_session_cfg cfg = new(sid);
    mz_patch_cfg none[$];
    logic [31:0] instr = 32'h00e10000 + 32'(sid);
    string label;
    cfg.vlan_on = vlan;
    cfg.ts_on = ts;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd60000;
    cfg.mss = 1460;
    if (index >= 0) tls_session(cfg, index);
    open_session(cfg);
    label = $sformatf("%s%s%s", cfg.mode.name(), vlan ? ", 802.1Q" : "", ts ? ", timestamps" : "");

    // One template a body length, each fired once on its own tick
    for (int len = 1; len <= 8; len++) begin
      mz_bytes_t text;
      logic [15:0] tag;
      mz_tick hit;
      int fired_before;
      int refused_before;
      longint latency;
      int tmpl = base + len;
      for (int b = 0; b < len; b++) text.push_back(8'h30 + 8'(b));
      template_load(tmpl, sid, text, none, 256 * (tmpl % 64), tag);
      expect_ok(tag, $sformatf("TMPL_LOAD of a %0d-byte body", len));
      arm_ok(tmpl, tmpl, instr + 32'(len << 8), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      env.wait_cycles(400);
      fired_before = count_events(mz_pkg::EVT_FIRED);
      refused_before = count_events(mz_pkg::EVT_REFUSED);
      hit = make_tick(instr + 32'(len << 8), 64'd1);
      send_tick(hit);
      wait_events(mz_pkg::EVT_FIRED, fired_before + 1, 3000);
      env.wait_cycles(50);
      check(count_events(mz_pkg::EVT_REFUSED) == refused_before, $sformatf(
            "%s, %0d-byte body: no refusal", label, len));
      latency = latency_since(hit, sid);
      progress($sformatf("%s, %0d-byte body: tick to wire %0d cycles", label, len, latency));
      // Tick to wire on an idle port is at most 12 cycles (The fire path)
      check(latency >= 0 && latency <= 12, $sformatf(
            "%s, %0d-byte body: tick to wire %0d cycles, at most 12", label, len, latency));
      if (latency > worst_latency) worst_latency = latency;
    end
  endtask

  task body();
    env.mac_tx.pace_enable = $test$plusargs("PACE");
    run_session(20, -1, 1'b0, 1'b0, 200);
    run_session(21, 0, 1'b0, 1'b0, 210);
    run_session(22, 1, 1'b0, 1'b0, 220);
    run_session(23, 2, 1'b1, 1'b0, 230);
    run_session(24, 3, 1'b0, 1'b1, 240);
    run_session(25, 4, 1'b1, 1'b1, 250);
    if (worst_latency >= 0)
      $display("FIGURE short_body_tick_to_wire_cycles %0d cycles limit 12", worst_latency);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
