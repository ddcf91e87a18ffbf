// Hit-time TLS fires of templates of 1 to 6 bytes

class mz_test_tls_short_fire extends mz_top_test;
  localparam int Lengths[6] = '{1, 2, 3, 4, 5, 6};
  // A TLS template is fireable 160 cycles after its ARM, and this waits well past that
  localparam int ArmToTick = 400;
  localparam int TickToWireLimit = 12;

  function new(mz_tb_env env);
    super.new(env, "tls_short_fire");
    watchdog_cycles = 400000;
  endfunction

  // One session of a key size, each length fired once on its own tick
  task run_session(int sid, int index, int first_tmpl, int first_trg);
    mz_session_cfg cfg = new(sid);
    mz_patch_cfg none[$];
    logic [15:0] tag;
    cfg.mss = 1460;
    cfg.rec_seq = 0;
    tls_session(cfg, index);
    open_session(cfg);
    progress($sformatf("session %0d, %s", sid, cfg.mode.name()));
    foreach (Lengths[i]) begin
      mz_bytes_t text;
      for (int b = 0; b < Lengths[i]; b++) text.push_back(8'h61 + 8'((b + i) % 26));
      template_load(first_tmpl + i, sid, text, none, 256 * i, tag);
      expect_ok(tag, $sformatf("TMPL_LOAD of %0d bytes", Lengths[i]));
    end
    foreach (Lengths[i]) begin
      int trg = first_trg + i;
      logic [31:0] instr = 32'h00c7_0000 + 32'(trg);
      mz_tick hit = make_tick(instr, 64'd1);
      longint latency;
      int outcomes_before = count_events(mz_pkg::EVT_FIRED) + count_events(mz_pkg::EVT_REFUSED);
      arm_ok(trg, first_tmpl + i, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      env.wait_cycles(ArmToTick);
      send_tick(hit);
      for (
          int cycle = 0;
          cycle < 3000 && count_events(
              mz_pkg::EVT_FIRED
          ) + count_events(
              mz_pkg::EVT_REFUSED
          ) == outcomes_before;
          cycle++
      )
      env.wait_cycles(1);
      latency = latency_since(hit, sid);
      progress($sformatf(
               "%0d-byte body: tick to wire %0d cycles, %0d FIRED, %0d REFUSED",
               Lengths[i],
               latency,
               fires_of(
                   trg
               ),
               refusals_of(
                   trg
               )
               ));
      check(fires_of(trg) == 1 && refusals_of(trg) == 0, $sformatf(
            "%0d-byte body on session %0d fired whole, saw %0d FIRED and %0d REFUSED (%0d KILL)",
            Lengths[i],
            sid,
            fires_of(
                trg
            ),
            refusals_of(
                trg
            ),
            refusals_of(
                trg, mz_pkg::RSN_KILL
            )
            ));
      check(
          latency >= 0 && latency <= TickToWireLimit, $sformatf(
          "%0d-byte body: tick to wire %0d cycles, limit %0d", Lengths[i], latency, TickToWireLimit
          ));
      env.wait_cycles(200);
    end
  endtask

  task body();
    // Take every beat at once, so the checksum beat comes as early as it can
    env.mac_tx.pace_enable = 1'b0;
    run_session(42, 2, 100, 3600);
    run_session(43, 3, 110, 3610);
    drain();
    check_capture();
    check_records(1'b0);
  endtask
endclass
