// Tick-to-wire figure on TLS sessions

class mz_test_tls_tick_to_wire extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "tls_tick_to_wire");
    watchdog_cycles = 400000;
  endfunction

  task body();
    longint worst = -1;
    mz_session_cfg aes128 = new(40);
    mz_session_cfg aes256 = new(41);
    aes128.ts_on   = 1'b1;
    aes128.rec_seq = 0;
    tls_session(aes128, 6);
    open_session(aes128);
    aes256.vlan_on = 1'b1;
    aes256.rec_seq = 0;
    tls_session(aes256, 7);
    open_session(aes256);
    load_order(80, 40, 256);
    load_order(82, 41, 64);

    // Each fire follows the rebuild of the last one's record, so every frame
    // takes the direct path
    for (int i = 0; i < 8; i++) begin
      int sid = 40 + (i % 2);
      logic [31:0] instr = 32'h00b40000 + 32'(i);
      mz_tick hit = make_tick(instr, 64'd1);
      longint latency;
      arm_ok(4000 + i, (sid == 40) ? 80 : 82, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      env.wait_cycles(2000);
      send_tick(hit);
      env.wait_cycles(400);
      latency = latency_since(hit, sid);
      check(latency >= 0, $sformatf("TLS session %0d sent a frame", sid));
      progress($sformatf("session %0d: tick to wire %0d cycles", sid, latency));
      if (latency > worst) worst = latency;
    end
    // Report only a measured figure

    if (worst >= 0) $display("FIGURE tls_tick_to_wire_cycles %0d cycles limit 12", worst);
    check(worst >= 0 && worst <= 12, $sformatf("TLS tick to wire %0d cycles against 12", worst));
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
