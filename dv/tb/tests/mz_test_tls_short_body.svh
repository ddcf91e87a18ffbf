// TLS fires of short bodies, where the tag falls in the first record beats

class mz_test_tls_short_body extends mz_top_test;
  localparam int Sid = 34;
  localparam int Lengths[8] = '{1, 2, 3, 5, 8, 11, 16, 24};

  function new(mz_tb_env env);
    super.new(env, "tls_short_body");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_patch_cfg none[$];
    logic [15:0] tag;
    cfg.rec_seq = 0;
    tls_session(cfg, 2);
    open_session(cfg);

    // Load one template a length, no fields
    foreach (Lengths[i]) begin
      mz_bytes_t text;
      for (int b = 0; b < Lengths[i]; b++) text.push_back(8'h30 + 8'((b + i) % 10));
      template_load(80 + i, Sid, text, none, 256 * i, tag);
      expect_ok(tag, $sformatf("TMPL_LOAD of %0d bytes", Lengths[i]));
    end

    // Fire each once, alone and then as a pair on one tick
    foreach (Lengths[i]) begin
      int fired_before = count_events(mz_pkg::EVT_FIRED);
      logic [31:0] instr = 32'h00c3_0000 + 32'(i);
      arm_ok(3400 + i, 80 + i, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      progress($sformatf("fire of a %0d-byte body", Lengths[i]));
      send_tick(make_tick(instr, 64'd1));
      wait_events(mz_pkg::EVT_FIRED, fired_before + 1, 20000);
      env.wait_cycles(200);
    end
    for (int i = 0; i < 7; i++) begin
      int fired_before = count_events(mz_pkg::EVT_FIRED);
      logic [31:0] instr = 32'h00c4_0000 + 32'(i);
      arm_ok(3410 + 2 * i, 80 + i, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      arm_ok(3411 + 2 * i, 81 + i, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      progress($sformatf("pair of %0d- and %0d-byte bodies", Lengths[i], Lengths[i+1]));
      send_tick(make_tick(instr, 64'd1));
      wait_events(mz_pkg::EVT_FIRED, fired_before + 2, 20000);
      env.wait_cycles(200);
    end
    drain();
    check_capture();
    check_records(1'b0);
  endtask
endclass
