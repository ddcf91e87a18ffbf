// Third fire after an aborted second with the request port busy

class mz_test_sp6_third_busy extends mz_tls_send_test;
  localparam int SidA = 39;
  localparam int SidC = 42;
  localparam int TmplC = 156;
  // Interface guide, second-fire target, applied to the frame that follows an aborted one
  localparam int PortGap = 3;
  // Tick-to-wire target on an idle port
  localparam int TickToWire = 12;

  function new(mz_tb_env env);
    super.new(env, "sp6_third_busy");
    watchdog_cycles = 600000;
  endfunction

  function bit of_session(mz_frame frame, int sid);
    mz_segment segment = mz_parse_frame(frame.data);
    return segment.tuple_valid && segment.src_port == env.model.sessions[sid].src_port;
  endfunction

  // Three hits on A whose second aborts on the window, and a hit on C a set number of
  // cycles after A's tick, so that C's fire asks for its preparation near A's third take
  task round(int base, int delay, ref longint worst);
    logic [31:0] instr = 32'h00ea0000 + 32'(base);
    logic [31:0] instr_c = 32'h00eb0000 + 32'(base);
    int tmpls[3] = '{153, 154, 155};
    mz_tick hit = make_tick(instr, 64'd1);
    mz_tick hit_c = make_tick(instr_c, 64'd1);
    int first = env.mac_tx.history.size();
    int fired_before = count_events(mz_pkg::EVT_FIRED);
    string label = $sformatf("C's tick %0d cycles behind", delay);

    env.peer.set_window(SidA, 260);
    env.wait_cycles(100);
    for (int i = 0; i < 3; i++)
      arm_ok(base + i, tmpls[i], instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(base + 3, TmplC, instr_c, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    progress($sformatf("%s: three hits on session %0d, second refused by the window", label, SidA));
    fork
      send_tick(hit);
      begin
        while (hit.last_beat_cycle < 0) env.wait_cycles(1);
        env.wait_cycles(delay);
        send_tick(hit_c);
      end
    join
    wait_events(mz_pkg::EVT_FIRED, fired_before + 3, 3000);
    env.wait_cycles(600);
    check(refusals_of(base + 1, 0) == 1, $sformatf("%s: second hit refused by the window", label));
    check(fires_of(base) == 1 && fires_of(base + 2) == 1 && fires_of(base + 3) == 1, $sformatf(
          "%s: first and third hits of A and the hit of C fired", label));
    progress($sformatf(
             "%s: C's tick ended %0d cycles after A's",
             label,
             hit_c.last_beat_cycle - hit.last_beat_cycle
             ));

    // The frame after the aborted one, of either session
    for (int i = first; i + 1 < env.mac_tx.history.size(); i++) begin
      mz_frame frame = env.mac_tx.history[i];
      mz_frame next = env.mac_tx.history[i+1];
      longint  gap;
      int      next_sid = -1;
      if (!frame.aborted || frame.first_valid_cycle < hit.last_beat_cycle) continue;
      gap = next.first_valid_cycle - frame.last_beat_cycle;
      if (of_session(next, SidA)) next_sid = SidA;
      else if (of_session(next, SidC)) next_sid = SidC;
      progress($sformatf(
               "%s: frame of session %0d %0d cycles after the aborted one", label, next_sid, gap));
      // C's frame may also wait for its own tick-to-wire time
      if (next_sid == SidC && hit_c.last_beat_cycle + TickToWire > frame.last_beat_cycle + PortGap)
      begin
        check(next.first_valid_cycle - hit_c.last_beat_cycle <= TickToWire, $sformatf(
              "%s: C's frame %0d cycles after its tick, limit %0d",
              label,
              next.first_valid_cycle - hit_c.last_beat_cycle,
              TickToWire
              ));
        continue;
      end
      check(gap <= PortGap, $sformatf(
            "%s: frame %0d cycles after the aborted one, limit %0d", label, gap, PortGap));
      if (gap > worst) worst = gap;
    end

    // A's third frame against the frame ahead of it, which it waited behind
    for (int i = first + 1; i < env.mac_tx.history.size(); i++) begin
      mz_frame frame = env.mac_tx.history[i];
      mz_frame ahead = env.mac_tx.history[i-1];
      longint  gap;
      bit      own = !frame.aborted && of_session(frame, SidA);
      if (!own || frame.first_valid_cycle < hit.last_beat_cycle) continue;
      if (!ahead.aborted && !of_session(ahead, SidC)) continue;
      gap = frame.first_valid_cycle - ahead.last_beat_cycle;
      progress($sformatf(
               "%s: third frame of A %0d cycles after the frame ahead (%s)",
               label,
               gap,
               ahead.aborted ? "aborted second" : "session C"
               ));
      check(gap <= PortGap, $sformatf(
            "%s: third frame %0d cycles after the frame ahead, limit %0d", label, gap, PortGap));
      if (gap > worst) worst = gap;
    end
    env.peer.set_window(SidA, 60000);
    env.wait_cycles(300);
  endtask

  task body();
    mz_session_cfg cfg_a = new(SidA);
    mz_session_cfg cfg_c = new(SidC);
    longint worst = -1;
    cfg_a.ts_on = 1'b1;
    cfg_a.peer_wscale = 0;
    cfg_a.peer_wnd = 16'd60000;
    cfg_a.rec_seq = 9;
    tls_session(cfg_a, 2);
    open_session(cfg_a);
    cfg_c.ts_on   = 1'b1;
    cfg_c.rec_seq = 0;
    tls_session(cfg_c, 3);
    open_session(cfg_c);
    load_order(153, SidA, 64);
    load_order(154, SidA, 256);
    load_order(155, SidA, 120);
    load_order(TmplC, SidC, 120);

    // Sweep C's tick across the cycles around the third fire's take
    for (int delay = 12; delay <= 22; delay++) round(1500 + 10 * (delay - 12), delay, worst);
    for (int delay = 26; delay <= 42; delay += 4) round(1700 + 10 * (delay - 26), delay, worst);
    if (worst >= 0)
      $display("FIGURE sp6_after_abort_busy_cycles %0d cycles limit %0d", worst, PortGap);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
