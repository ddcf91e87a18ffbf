// Drain takes the lowest CAM entry

class mz_test_drain_lowest extends mz_top_test;
  localparam int Sid = 12;
  localparam int Tmpl = 24;
  localparam int FirstTrg = 600;
  localparam logic [31:0] Instr = 32'h00d1_4c03;
  localparam int Trials = 8;
  // Every drain move is done well within this
  localparam int SettleCycles = 300;

  function new(mz_tb_env env);
    super.new(env, "drain_lowest");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    int residents = 2 * mz_pkg::CfgWays;
    int total = residents + mz_pkg::CfgCamEntries;
    int next_trg = FirstTrg;
    int bucket0;
    open_session(cfg);
    load_order(Tmpl, Sid, 80);
    env.model.place_settled = 1'b1;

    // Fill both buckets of one instrument, then every CAM entry
    progress($sformatf("arming %0d triggers on one instrument", total));
    for (int i = 0; i < total; i++) begin
      arm_ok(next_trg, Tmpl, Instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b0, mz_pkg::COND_EQ);
      next_trg++;
    end
    check(env.model.cam_used() == mz_pkg::CfgCamEntries, "every CAM entry is in use");
    bucket0 = env.model.bucket_of(0, Instr);

    // Free a bucket way, let the drain move one entry, then ARM into the CAM entry it left
    for (int trial = 0; trial < Trials; trial++) begin
      int way = trial % mz_pkg::CfgWays;
      int resident = env.model.bank_table[0][bucket0][way];
      logic [15:0] tag;
      logic [7:0] status;
      logic [63:0] detail;
      logic [15:0] expected_place;
      disarm(resident, tag);
      expect_ok(tag, $sformatf("DISARM of trigger %0d", resident));
      env.wait_cycles(SettleCycles + 7 * trial);
      arm(next_trg, Tmpl, Instr, 1'b0, mz_pkg::COND_EQ, 64'd0, 1, mz_pkg::SPEC_HEADER, tag);
      expected_place = env.model.place_code(next_trg);
      done_status(tag, status, detail);
      progress($sformatf(
               "trial %0d: way %0d freed, ARM placed at 0x%04x, expected 0x%04x",
               trial,
               way,
               detail[15:0],
               expected_place
               ));
      check(status == 8'h00 && detail[15:0] == expected_place, $sformatf(
            "ARM after the drain placed at 0x%04x with status 0x%02x, expected 0x%04x",
            detail[15:0],
            status,
            expected_place
            ));
      next_trg++;
    end
    drain();
  endtask
endclass
