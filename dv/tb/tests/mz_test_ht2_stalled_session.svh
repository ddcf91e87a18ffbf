// A session stalled on a zero window does not hold fires of other sessions

class mz_test_ht2_stalled_session extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "ht2_stalled_session");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg stalled = new(26);
    mz_session_cfg idle = new(27);
    mz_bytes_t message;
    logic [15:0] tag;
    logic [31:0] stalled_instr = 32'h00d60000;
    logic [31:0] idle_instr = 32'h00d60001;
    longint worst = -1;
    int segments_before;
    stalled.ts_on = 1'b1;
    stalled.peer_wscale = 0;
    stalled.peer_wnd = 16'd700;
    stalled.mss = 300;
    stalled.rec_seq = 0;
    tls_session(stalled, 4);
    open_session(stalled);
    idle.ts_on   = 1'b1;
    idle.rec_seq = 0;
    tls_session(idle, 5);
    open_session(idle);
    for (int i = 0; i < 4; i++) load_order(160 + i, 26, 128);
    load_order(164, 27, 256);
    for (int i = 0; i < 4; i++)
      arm_ok(900 + i, 160 + i, stalled_instr, 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    for (int round = 0; round < 4; round++)
      arm_ok(910 + round, 164, idle_instr + 32'(round << 8), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    // A 2,000-byte message starts, and the window shuts after its first segments
    for (int i = 0; i < 2000; i++) message.push_back(8'(i * 7));
    write_buffer(32768, message);
    segments_before = env.peer.by_sid(26).whole_segments;
    host_send(26, 32768, 2000, 1'b0, tag);
    for (int i = 0; i < 3000 && env.peer.by_sid(26).whole_segments == segments_before; i++)
      env.wait_cycles(1);
    env.peer.set_window(26, 0);
    env.wait_cycles(400);
    progress("message started and held by a zero window");

    // Ticks on the stalled session, then on an idle one
    for (int round = 0; round < 4; round++) begin
      mz_tick hit;
      longint latency;
      send_tick(make_tick(stalled_instr, 64'd1));
      env.wait_cycles(1000);
      // The stalled session's hits drain from the hit queue first
      send_tick(make_tick(stalled_instr, 64'd1));
      env.wait_cycles(60);
      hit = make_tick(idle_instr + 32'(round << 8), 64'd1);
      send_tick(hit);
      env.wait_cycles(400);
      latency = latency_since(hit, 27);
      progress($sformatf("round %0d: idle session tick to wire %0d cycles", round, latency));
      check(latency >= 0, "idle session fired");
      if (latency > worst) worst = latency;
    end
    check(fires_of(900) + fires_of(901) + fires_of(902) + fires_of(903) == 0,
          "no fire of the stalled session while its message is held");
    if (worst >= 0)
      $display("FIGURE stalled_neighbour_tick_to_wire_cycles %0d cycles limit 12", worst);
    check(worst >= 0 && worst <= 12, $sformatf("tick to wire %0d cycles against 12", worst));

    // The window opens and the message completes
    env.peer.set_window(26, 60000);
    expect_ok(tag, "HOST_SEND after the window opened");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
