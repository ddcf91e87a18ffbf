// Hit during the first build of a template

class mz_test_ht1_first_build extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "ht1_first_build");
    watchdog_cycles = 300000;
  endfunction

  // Tick a number of cycles after the ARM's completion, while both records are built
  task hit_after_arm(int sid, int tmpl, int trg, int offset, string label);
    logic [31:0] instr = 32'h00d50000 + 32'(trg);
    mz_tick hit = make_tick(instr, 64'd1);
    logic [15:0] tags[2];
    mz_event done[2];
    int fired_before = count_events(mz_pkg::EVT_FIRED);
    arm(trg, tmpl, instr, 1'b1, mz_pkg::COND_ANY, 64'd0, 1, mz_pkg::SPEC_HEADER, tags[0]);
    arm(trg + 1, tmpl, instr, 1'b1, mz_pkg::COND_ANY, 64'd0, 1, mz_pkg::SPEC_HEADER, tags[1]);
    wait_done(tags[0], done[0]);
    wait_done(tags[1], done[1]);
    if (done[0] == null || done[1] == null) begin
      check(1'b0, $sformatf("%s: both ARMs completed", label));
      return;
    end
    while (mz_now() < done[0].cycle + offset - 2 || mz_now() < done[1].cycle) env.wait_cycles(1);
    progress($sformatf("%s: tick %0d cycles after the ARM completion", label, offset));
    send_tick(hit);
    wait_events(mz_pkg::EVT_FIRED, fired_before + 2, 4000);
    check(fires_of(trg) == 1 && fires_of(trg + 1) == 1, $sformatf("%s: both hits fired", label));
    check(frames_of(trg) == 1 && frames_of(trg + 1) == 1, $sformatf(
          "%s: both frames whole and as predicted", label));
  endtask

  task body();
    mz_session_cfg aes128 = new(21);
    mz_session_cfg aes256 = new(22);
    aes128.ts_on   = 1'b1;
    aes128.rec_seq = 0;
    tls_session(aes128, 2);
    open_session(aes128);
    aes256.rec_seq = 4;
    tls_session(aes256, 3);
    open_session(aes256);

    // A fresh template for every case, so that each hit finds its slots in their first build
    for (int i = 0; i < 4; i++) begin
      load_order(140 + i, 21, 256);
      load_order(150 + i, 22, 200);
    end
    for (int i = 0; i < 4; i++) begin
      int offsets[4] = '{5, 20, 40, 80};
      hit_after_arm(21, 140 + i, 800 + 2 * i, offsets[i], $sformatf(
                    "AES-128, %0d cycles", offsets[i]));
      env.wait_cycles(1000);
      hit_after_arm(22, 150 + i, 820 + 2 * i, offsets[i], $sformatf(
                    "AES-256, %0d cycles", offsets[i]));
      env.wait_cycles(1000);
    end
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
