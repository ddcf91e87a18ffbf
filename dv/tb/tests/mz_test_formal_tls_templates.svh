// TLS fires of every template at the formal size

class mz_test_formal_tls_templates extends mz_top_test;
  localparam int Sid = 1;
  localparam int BodyLen = 64;
  // A TLS template is fireable 160 cycles after its ARM, and this waits well past that
  localparam int ArmToTick = 400;
  localparam int TickToWireLimit = 12;

  function new(mz_tb_env env);
    super.new(env, "formal_tls_templates");
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_patch_cfg none[$];
    logic [15:0] tag;
    cfg.ts_on = 1'b1;
    cfg.mss = 1460;
    cfg.rec_seq = 0;
    tls_session(cfg, 4);
    open_session(cfg);

    // Load every template of the build on the session
    for (int tmpl = 0; tmpl < mz_pkg::CfgTemplates; tmpl++) begin
      mz_bytes_t text = order_body(BodyLen, Sid);
      text[20] = 8'h30 + 8'(tmpl);
      template_load(tmpl, Sid, text, none, 256 * tmpl, tag);
      expect_ok(tag, $sformatf("TMPL_LOAD of template %0d", tmpl));
    end

    // Arm one trigger a template, wait, then tick
    for (int tmpl = 0; tmpl < mz_pkg::CfgTemplates; tmpl++) begin
      logic [31:0] instr = 32'h00f0_0010 + 32'(tmpl);
      mz_tick hit = make_tick(instr, 64'd3);
      longint latency;
      int fired_before = count_events(mz_pkg::EVT_FIRED);
      arm_ok(tmpl, tmpl, instr, 64'd3, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      env.wait_cycles(ArmToTick);
      progress($sformatf("tick on trigger %0d, template %0d", tmpl, tmpl));
      send_tick(hit);
      wait_events(mz_pkg::EVT_FIRED, fired_before + 1, 4000);
      latency = latency_since(hit, Sid);
      progress($sformatf("template %0d: tick to wire %0d cycles", tmpl, latency));
      check(fires_of(tmpl) == 1, $sformatf("trigger %0d fired once, saw %0d", tmpl, fires_of(tmpl)
            ));
      check(refusals_of(tmpl) == 0, $sformatf(
            "trigger %0d refused %0d times", tmpl, refusals_of(tmpl)));
      check(latency >= 0 && latency <= TickToWireLimit, $sformatf(
            "template %0d: tick to wire %0d cycles, limit %0d", tmpl, latency, TickToWireLimit));
      env.wait_cycles(200);
    end
    drain();
    check_capture();
    check_records(1'b0);
  endtask
endclass
