// TLS tick to wire at 75% fill

class mz_test_tls_tick_to_wire_variants extends mz_fill_test;
  function new(mz_tb_env env);
    super.new(env, "tls_tick_to_wire_variants");
  endfunction

  task body();
    mz_session_cfg filler = new(0);
    bit missed = 1'b0;

    // Fill the table from a plain session
    open_session(filler);
    load_order(0, 0, 128);
    fill_table(75, 0);
    check(table_full_count() == 0, "no TABLE_FULL while filling to 75%");

    // Install one TLS session for each key size, tag and option mix
    for (int variant = 0; variant < 8; variant++) begin
      mz_session_cfg cfg = new(40 + variant);
      cfg.vlan_on = variant[1];
      cfg.ts_on   = variant[2];
      cfg.rec_seq = 64'(variant);
      tls_session(cfg, variant);
      open_session(cfg);
      load_order(100 + variant, 40 + variant, 256);
    end

    // Measure each variant on an idle port, long after its template was armed
    for (int variant = 0; variant < 8; variant++) begin
      int sid = 40 + variant;
      int trg = 16 * (200 + variant) + 15;
      logic [31:0] instr = 32'h00b50000 + 32'(variant);
      mz_tick hit = make_tick(instr, 64'd7);
      string label = {
        (variant % 2 == 0) ? "aes128" : "aes256",
        variant[1] ? "_vlan" : "",
        variant[2] ? "_timestamps" : ""
      };
      longint latency;
      arm_ok(trg, 100 + variant, instr, 64'd7, 1, mz_pkg::SPEC_HEADER);
      env.wait_cycles(2000);
      send_tick(hit);
      env.wait_cycles(400);
      latency = latency_since(hit, sid);
      check(latency >= 0, $sformatf("session %0d (%s) sent a frame", sid, label));
      progress($sformatf("session %0d (%s): tick to wire %0d cycles", sid, label, latency));
      if (latency >= 0)
        $display("FIGURE tick_to_wire_%s_cycles %0d cycles limit 12", label, latency);
      if (latency < 0 || latency > 12) missed = 1'b1;
    end
    check(!missed, "every TLS variant within 12 cycles");

    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
