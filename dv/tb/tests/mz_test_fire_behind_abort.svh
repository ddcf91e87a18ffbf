// Fires right behind a raw frame or an aborted fire of their session

class mz_test_fire_behind_abort extends mz_top_test;
  int rounds;

  function new(mz_tb_env env);
    super.new(env, "fire_behind_abort");
    watchdog_cycles = 1500000;
  endfunction

  function void expect_fired(int trg, int fired, string label);
    check(fires_of(trg) == fired, $sformatf(
          "%s: trigger %0d fired %0d times, expected %0d", label, trg, fires_of(trg), fired));
    check(refusals_of(trg) == 0, $sformatf(
          "%s: trigger %0d refused %0d times", label, trg, refusals_of(trg)));
  endfunction

  // Cycles from each frame's last beat to the next frame's first valid beat.
  // The second fire finds the first on the wire and starts within 3 cycles of
  // its last beat (The fire path).
  task measure_gaps(longint after, string label);
    longint last_end = -1;
    string  text = "";
    int     count = 0;
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.first_valid_cycle < after) continue;
      if (last_end >= 0) begin
        longint gap = frame.first_valid_cycle - last_end;
        text = {text, $sformatf(" %0d", gap)};
        if (count == 1) begin
          check(gap <= 3, $sformatf(
                "%s: second fire %0d cycles after the first, at most 3", label, gap));
        end
      end
      last_end = frame.last_beat_cycle;
      count++;
    end
    progress($sformatf("%s: gaps between frames%s", label, text));
  endtask

  // Three fires of a long template behind a raw frame, their ticks a gap apart
  task behind_raw(int sid, int index, int base);
    mz_session_cfg cfg = new(sid);
    mz_bytes_t raw_frame;
    logic [15:0] tag;
    logic [31:0] instr = 32'h00e20000 + 32'(sid << 4);
    string label;
    cfg.ts_on = 1'b0;
    cfg.peer_wscale = 4;
    cfg.peer_wnd = 16'd4000;
    cfg.mss = 1460;
    if (index >= 0) tls_session(cfg, index);
    open_session(cfg);
    label = $sformatf("%s behind a raw frame", cfg.mode.name());
    load_order(base, sid, 164);
    for (int t = 0; t < 3; t++) begin
      arm_ok(base + t, base, instr + 32'(t), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    end
    for (int b = 0; b < 110; b++) raw_frame.push_back(8'(b * 7 + 3));
    raw_frame[12] = 8'h88;
    raw_frame[13] = 8'hb5;
    write_buffer(8192, raw_frame);
    env.wait_cycles(400);
    for (int gap = 8; gap <= 25; gap++) begin
      int fired_before = count_events(mz_pkg::EVT_FIRED);
      longint start = mz_now();
      host_send(sid, 8192, 110, 1'b1, tag);
      env.wait_cycles(12);
      for (int t = 0; t < 3; t++) begin
        send_tick(make_tick(instr + 32'(t), 64'd1));
        env.wait_cycles(gap);
      end
      wait_events(mz_pkg::EVT_FIRED, fired_before + 3, 5000);
      expect_ok(tag, "RAW_SEND");
      env.wait_cycles(1500);
      measure_gaps(start, $sformatf("%s, ticks %0d cycles apart", label, gap));
      rounds++;
    end
    for (int t = 0; t < 3; t++) expect_fired(base + t, 18, label);
  endtask

  // A long fire that fails its window check, and a shorter one of the same
  // session that fits, on the same tick or on a tick a few cycles later
  task behind_abort(int sid, int index, int base);
    mz_session_cfg cfg = new(sid);
    logic [31:0] instr = 32'h00e30000 + 32'(sid << 4);
    string label;
    cfg.ts_on = 1'b0;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd200;
    cfg.mss = 1460;
    if (index >= 0) tls_session(cfg, index);
    open_session(cfg);
    label = $sformatf("%s behind an aborted fire", cfg.mode.name());
    load_order(base, sid, 256);
    load_order(base + 1, sid, 150);
    arm_ok(base, base, instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(base + 1, base + 1, instr + 32'd1, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
           mz_pkg::COND_ANY);
    arm_ok(base + 2, base + 1, instr, 64'd1, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_EQ);
    env.wait_cycles(400);
    for (int gap = -1; gap <= 12; gap++) begin
      int fired_before = count_events(mz_pkg::EVT_FIRED);
      if (gap < 0) begin
        send_tick(make_tick(instr, 64'd1));
      end else begin
        send_tick(make_tick(instr, 64'd2));
        env.wait_cycles(gap);
        send_tick(make_tick(instr + 32'd1, 64'd1));
      end
      wait_events(mz_pkg::EVT_FIRED, fired_before + 1, 5000);
      env.wait_cycles(1500);
      rounds++;
    end
    check(fires_of(base) == 0, $sformatf("%s: the long fire never fits", label));
    check(refusals_of(base, 0) == 14, $sformatf(
          "%s: long fire refused PEER_WINDOW 14 times, saw %0d of %0d refusals",
          label,
          refusals_of(
              base, 0
          ),
          refusals_of(
              base
          )
          ));
    expect_fired(base + 1, 13, label);
    expect_fired(base + 2, 1, label);
  endtask

  task body();
    env.mac_tx.pace_enable = $test$plusargs("PACE");
    behind_raw(26, 0, 300);
    behind_raw(27, 1, 310);
    behind_raw(28, -1, 320);
    behind_abort(29, -1, 330);
    behind_abort(30, 2, 340);
    behind_abort(31, 3, 350);
    progress($sformatf("%0d rounds", rounds));
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
