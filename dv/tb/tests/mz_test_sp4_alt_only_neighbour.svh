// Fire of another session behind three hits of one tick

class mz_test_sp4_alt_only_neighbour extends mz_tls_send_test;
  localparam int SidA = 37;
  localparam int SidB = 38;
  localparam int TmplB = 152;
  // Interface guide, second-fire target: a frame that waits for the port starts within
  // 3 cycles of the last beat of the frame ahead of it
  localparam int PortGap = 3;
  // Tick-to-wire target on an idle port, which bounds the start when the port frees early
  localparam int TickToWire = 12;

  function new(mz_tb_env env);
    super.new(env, "sp4_alt_only_neighbour");
    watchdog_cycles = 400000;
  endfunction

  function bit of_session(mz_frame frame, int sid);
    mz_segment segment = mz_parse_frame(frame.data);
    return segment.tuple_valid && segment.src_port == env.model.sessions[sid].src_port;
  endfunction

  // Three hits on session A; B's tick ends while A's second frame is on the wire
  task round(int base, int tmpls[3], int window, int ahead, string label, ref longint worst);
    logic [31:0] instr = 32'h00e80000 + 32'(base);
    logic [31:0] instr_b = 32'h00e90000 + 32'(base);
    mz_tick hit;
    mz_tick hit_b;
    int first = env.mac_tx.history.size();
    int found = -1;
    longint gap;
    longint bound;

    env.peer.set_window(SidA, window);
    env.wait_cycles(100);
    for (int i = 0; i < 3; i++)
      arm_ok(base + i, tmpls[i], instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(base + 3, TmplB, instr_b, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    progress($sformatf("%s: three hits on session %0d", label, SidA));
    hit = make_tick(instr, 64'd1);
    send_tick(hit);

    // Send B's tick as the frame ahead of A's second starts, so that its last beat comes
    // while the second is on the wire; an aborted second is short, so its tick goes earlier
    for (int i = 0; i < 2000; i++) begin
      if (env.mac_tx.history.size() > first - ahead && env.mac_tx.current != null &&
          env.mac_tx.current.first_valid_cycle > env.mac_tx.history[$].last_beat_cycle)
        break;
      env.wait_cycles(1);
    end
    check(env.mac_tx.current != null, $sformatf("%s: frame of A on the wire", label));
    progress($sformatf("%s: tick on session %0d during frame %0d of A", label, SidB, 2 - ahead));
    hit_b = make_tick(instr_b, 64'd1);
    send_tick(hit_b);
    env.wait_cycles(1500);

    // B's frame against the frame ahead of it on the wire
    for (int i = first; i < env.mac_tx.history.size() && found < 0; i++) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.first_valid_cycle > hit_b.last_beat_cycle && !frame.aborted && of_session(
              frame, SidB
          ))
        found = i;
    end
    check(found > first, $sformatf("%s: session B sent a frame behind A's", label));
    if (found <= first) return;
    gap = env.mac_tx.history[found].first_valid_cycle - env.mac_tx.history[found-1].last_beat_cycle;
    bound = env.mac_tx.history[found-1].last_beat_cycle + PortGap;
    if (hit_b.last_beat_cycle + TickToWire > bound) bound = hit_b.last_beat_cycle + TickToWire;
    progress($sformatf(
             "%s: B's tick %0d cycles before the port freed, B's frame %0d cycles after it (%s frame ahead)",
             label,
             env.mac_tx.history[found-1].last_beat_cycle - hit_b.last_beat_cycle,
             gap,
             env.mac_tx.history[found-1].aborted ? "aborted" : "whole"
             ));
    check(env.mac_tx.history[found].first_valid_cycle <= bound, $sformatf(
          "%s: B's frame starts %0d cycles after the frame ahead, limit %0d (tick to wire %0d, limit %0d)",
          label,
          gap,
          PortGap,
          env.mac_tx.history[found].first_valid_cycle - hit_b.last_beat_cycle,
          TickToWire
          ));
    if (hit_b.last_beat_cycle + TickToWire <= env.mac_tx.history[found-1].last_beat_cycle + PortGap)
      if (gap > worst) worst = gap;
    env.peer.set_window(SidA, 60000);
    env.wait_cycles(300);
  endtask

  task body();
    mz_session_cfg cfg_a = new(SidA);
    mz_session_cfg cfg_b = new(SidB);
    longint worst_commit = -1;
    longint worst_abort = -1;
    cfg_a.ts_on = 1'b1;
    cfg_a.peer_wscale = 0;
    cfg_a.peer_wnd = 16'd60000;
    cfg_a.rec_seq = 3;
    tls_session(cfg_a, 6);
    open_session(cfg_a);
    cfg_b.ts_on   = 1'b1;
    cfg_b.rec_seq = 0;
    tls_session(cfg_b, 7);
    open_session(cfg_b);
    load_order(149, SidA, 64);
    load_order(150, SidA, 256);
    load_order(151, SidA, 120);
    load_order(TmplB, SidB, 120);

    // The second frame commits, twice, then aborts on the window, twice
    round(1400, '{149, 150, 151}, 60000, 0, "second commits", worst_commit);
    round(1410, '{149, 150, 151}, 60000, 0, "second commits again", worst_commit);
    round(1420, '{149, 150, 151}, 260, 1, "second aborts", worst_abort);
    round(1430, '{149, 150, 151}, 260, 1, "second aborts again", worst_abort);
    if (worst_commit >= 0)
      $display("FIGURE sp4_port_gap_commit_cycles %0d cycles limit %0d", worst_commit, PortGap);
    if (worst_abort >= 0)
      $display("FIGURE sp4_port_gap_abort_cycles %0d cycles limit %0d", worst_abort, PortGap);
    check(worst_commit >= 0,
          "a round with the port busy past B's tick-to-wire bound, second commits");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
