// Back-to-back fires of a short TLS template on one session

class mz_test_tls_short_stream extends mz_top_test;
  localparam int Sid = 38;
  localparam int Tmpl = 88;
  localparam int Trg = 3480;
  localparam logic [31:0] Instr = 32'h00c5_0000;
  localparam int Body = 16;
  localparam int Fires = 24;

  function new(mz_tb_env env);
    super.new(env, "tls_short_stream");
    watchdog_cycles = 600000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_patch_cfg none[$];
    mz_bytes_t text;
    logic [15:0] tag;
    mz_frame fires[$];
    longint line_cycles;
    longint interval;
    cfg.rec_seq = 0;
    tls_session(cfg, 3);
    open_session(cfg);
    for (int b = 0; b < Body; b++) text.push_back(8'h41 + 8'(b));
    template_load(Tmpl, Sid, text, none, 0, tag);
    expect_ok(tag, $sformatf("TMPL_LOAD of %0d bytes", Body));
    arm_ok(Trg, Tmpl, Instr, 64'd0, Fires, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    // Past the ARM-to-fireable bound of 160 cycles, so both first records are built
    env.wait_cycles(400);

    // One fire alone gives the frame size. A frame takes 23/125 cycles a byte
    // at 25 Gb/s and 575 MHz, counting 20 bytes of preamble and gap, which is
    // the line time that the later ticks are spaced by.
    write_reg(12'h048, 20000);
    send_tick(make_tick(Instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, 1, 20000);
    for (int cycle = 0; cycle < 2000 && env.scoreboard.fire_frames.size() == 0; cycle++)
      env.wait_cycles(1);
    if (env.scoreboard.fire_frames.size() == 0) begin
      check(1'b0, "the first fire reached the wire");
      return;
    end
    line_cycles = ((env.scoreboard.fire_frames[0].data.size() + 20) * 23 + 124) / 125;
    env.wait_cycles(200);

    // Ticks at the line time: a rebuild that keeps up sends a frame every line time
    progress($sformatf(
             "%0d ticks every %0d cycles on one %0d-byte TLS template", Fires - 1, line_cycles, Body
             ));
    for (int i = 1; i < Fires; i++) begin
      send_tick(make_tick(Instr, 64'd1));
      env.wait_cycles(int'(line_cycles));
    end
    wait_events(mz_pkg::EVT_FIRED, Fires, 20000);
    check(refusals_of(Trg) == 0, $sformatf("no fire is refused, saw %0d", refusals_of(Trg)));
    foreach (env.scoreboard.fire_frames[i]) begin
      mz_segment segment = mz_parse_frame(env.scoreboard.fire_frames[i].data);
      if (i > 0 && segment.valid && segment.src_port == env.model.sessions[Sid].src_port)
        fires.push_back(env.scoreboard.fire_frames[i]);
    end
    if (fires.size() > 1) begin
      interval = (fires[fires.size()-1].first_valid_cycle - fires[0].first_valid_cycle) /
          (fires.size() - 1);
      progress($sformatf(
               "%0d fires, one every %0d cycles against a line time of %0d",
               fires.size(),
               interval,
               line_cycles
               ));
      // One fire a tick, with ticks one line time apart, allows one frame a line time
      $display("FIGURE tls_short_fire_interval_cycles %0d cycles limit %0d", interval, line_cycles);
      check(interval <= line_cycles, $sformatf(
            "a fire every %0d cycles, at most the line time of %0d", interval, line_cycles));
    end else check(1'b0, "the stream reached the wire");
    drain();
    check_capture();
    check_records(1'b0);
  endtask
endclass
