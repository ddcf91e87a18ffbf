// TLS tick to wire with patched blocks in all four template rows

class mz_test_ht3_four_rows extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "ht3_four_rows");
    watchdog_cycles = 400000;
  endfunction

  // Four patched blocks, one in each 64-byte row, 31 patched bytes
  function void row_patches(ref mz_patch_cfg patches[$]);
    patches.delete();
    patches.push_back(mz_patch(34, 10, mz_pkg::PATCH_ASCII_CTR, 0));
    patches.push_back(mz_patch(72, 6, mz_pkg::PATCH_BCD_TIME, 0));
    patches.push_back(mz_patch(144, 4, mz_pkg::PATCH_BIN_CTR, 1));
    patches.push_back(mz_patch(240, 8, mz_pkg::PATCH_TICK_BIN, 2));
    patches.push_back(mz_patch(252, 3, mz_pkg::PATCH_SUM8, 0));
  endfunction

  task body();
    longint worst = -1;
    mz_session_cfg aes128 = new(44);
    mz_session_cfg aes256 = new(45);
    mz_patch_cfg patches[$];
    logic [15:0] tag;
    aes128.ts_on   = 1'b1;
    aes128.rec_seq = 0;
    tls_session(aes128, 6);
    open_session(aes128);
    aes256.vlan_on = 1'b1;
    aes256.ts_on   = 1'b1;
    aes256.rec_seq = 3;
    tls_session(aes256, 7);
    open_session(aes256);
    row_patches(patches);
    template_load(90, 44, order_body(256, 44), patches, 256 * 26, tag);
    expect_ok(tag, "TMPL_LOAD of a template patched in four rows");
    template_load(91, 45, order_body(256, 45), patches, 256 * 27, tag);
    expect_ok(tag, "TMPL_LOAD of a template patched in four rows");

    // One fire at a time, each after the rebuild of the record before
    for (int i = 0; i < 6; i++) begin
      int sid = 44 + (i % 2);
      logic [31:0] instr = 32'h00b50000 + 32'(i);
      mz_tick hit = make_tick(instr, 64'd1);
      longint latency;
      arm_ok(4100 + i, (sid == 44) ? 90 : 91, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      env.wait_cycles(2000);
      send_tick(hit);
      env.wait_cycles(400);
      latency = latency_since(hit, sid);
      check(latency >= 0, $sformatf("session %0d sent a frame", sid));
      progress($sformatf("session %0d: tick to wire %0d cycles", sid, latency));
      if (latency > worst) worst = latency;
    end
    if (worst >= 0) $display("FIGURE tls_four_rows_tick_to_wire_cycles %0d cycles limit 12", worst);
    check(worst >= 0 && worst <= 12, $sformatf("tick to wire %0d cycles against 12", worst));
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
