// Fires that start right behind another frame of their session

class mz_test_fire_behind_frame extends mz_top_test;
  localparam int Sid = 44;
  localparam int Tmpl = 120;
  localparam int FirstTrg = 3630;
  localparam int BodyLen = 164;
  localparam int RawLen = 110;
  localparam int RawOffset = 4096;
  localparam int Rounds = 24;
  // Every record is fireable again well within this after the frame that consumed it
  localparam int RoundGap = 600;

  function new(mz_tb_env env);
    super.new(env, "fire_behind_frame");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_patch_cfg none[$];
    mz_bytes_t raw;
    logic [15:0] tag;
    logic [31:0] instrs[3];
    cfg.mss = 1460;
    cfg.cwnd_floor = 200;
    cfg.rec_seq = 0;
    tls_session(cfg, 4);
    open_session(cfg);
    template_load(Tmpl, Sid, order_body(BodyLen, Sid), none, 0, tag);
    expect_ok(tag, $sformatf("TMPL_LOAD of %0d bytes", BodyLen));
    foreach (instrs[i]) begin
      instrs[i] = 32'h00ab_0c00 + 32'(i);
      arm_ok(FirstTrg + i, Tmpl, instrs[i], 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    end
    for (int i = 0; i < RawLen; i++) raw.push_back(8'(i * 13 + 5));
    raw[12] = 8'h88;
    raw[13] = 8'hb5;
    write_buffer(RawOffset, raw);
    env.wait_cycles(400);
    // Take every beat at once, so the checksum beat comes as early as it can
    env.mac_tx.pace_enable = 1'b0;

    // A raw frame, then ticks on the three instruments 8 to 25 cycles apart
    for (int round = 0; round < Rounds; round++) begin
      int outcomes_before = count_events(mz_pkg::EVT_FIRED) + count_events(mz_pkg::EVT_REFUSED);
      int lead = int'(env.prng.word() % 12);
      int gaps[2];
      foreach (gaps[i]) gaps[i] = 8 + int'(env.prng.word() % 18);
      host_send(0, RawOffset, RawLen, 1'b1, tag);
      env.wait_cycles(lead);
      send_tick(make_tick(instrs[0], 64'(round)));
      env.wait_cycles(gaps[0]);
      send_tick(make_tick(instrs[1], 64'(round)));
      env.wait_cycles(gaps[1]);
      send_tick(make_tick(instrs[2], 64'(round)));
      for (
          int cycle = 0;
          cycle < 4000 && count_events(
              mz_pkg::EVT_FIRED
          ) + count_events(
              mz_pkg::EVT_REFUSED
          ) < outcomes_before + 3;
          cycle++
      )
      env.wait_cycles(1);
      progress($sformatf(
               "round %0d, ticks %0d and %0d cycles apart: %0d FIRED, %0d REFUSED (%0d KILL)",
               round,
               gaps[0],
               gaps[1],
               count_events(
                   mz_pkg::EVT_FIRED
               ),
               count_events(
                   mz_pkg::EVT_REFUSED
               ),
               refusals_of(
                   FirstTrg, mz_pkg::RSN_KILL
               ) + refusals_of(
                   FirstTrg + 1, mz_pkg::RSN_KILL
               ) + refusals_of(
                   FirstTrg + 2, mz_pkg::RSN_KILL
               )
               ));
      env.wait_cycles(RoundGap);
    end
    foreach (instrs[i])
      check(fires_of(FirstTrg + i) == Rounds && refusals_of(FirstTrg + i) == 0, $sformatf(
            "trigger %0d fired %0d times of %0d and was refused %0d times (%0d KILL)",
            FirstTrg + i,
            fires_of(
                FirstTrg + i
            ),
            Rounds,
            refusals_of(
                FirstTrg + i
            ),
            refusals_of(
                FirstTrg + i, mz_pkg::RSN_KILL
            )
            ));
    drain();
    check_capture();
    check_records(1'b0);
  endtask
endclass
