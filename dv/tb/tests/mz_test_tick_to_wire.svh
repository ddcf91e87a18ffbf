// Tick-to-wire figure

class mz_test_tick_to_wire extends mz_fill_test;
  function new(mz_tb_env env);
    super.new(env, "tick_to_wire");
  endfunction

  task body();
    longint worst = -1;
    for (int sid = 0; sid < 4; sid++) begin
      mz_session_cfg cfg = new(sid);
      cfg.vlan_on = (sid % 2 == 1);
      cfg.ts_on   = (sid >= 2);
      open_session(cfg);
      load_order(sid, sid, 128);
    end
    fill_table(75, 0);
    check(table_full_count() == 0, "no TABLE_FULL while filling to 75%");

    // Measure on every session, each hit on its own instrument
    for (int i = 0; i < 8; i++) begin
      int trg = 16 * i + 15;
      measure(trg, i % 4, 32'h00f00000 + 32'(i), worst);
    end
    // Report only a measured figure

    if (worst >= 0) $display("FIGURE tick_to_wire_cycles %0d cycles limit 12", worst);
    check(worst >= 0 && worst <= 12, $sformatf("tick to wire %0d cycles against 12", worst));
    drain();
    check_capture();
  endtask
endclass
