// Fires of two ticks that wait behind one started TLS message

class mz_test_fire_order_behind_message extends mz_tcp_test;
  localparam int Sid = 53;
  localparam int Length = 2186;

  function new(mz_tb_env env);
    super.new(env, "fire_order_behind_message");
    watchdog_cycles = 300000;
  endfunction

  // Cycle of the first FIRED event of a trigger after a cycle, or -1
  function longint fired_cycle(int trg, longint after);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg &&
          item.cycle > after)
        return item.cycle;
    end
    return -1;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_session_cfg other = new(54);
    mz_session_cfg third = new(55);
    logic [31:0] other_instr = 32'h00ec0200;
    logic [31:0] long_instr = 32'h00ec0000;
    logic [31:0] short_instr = 32'h00ec0100;
    logic [15:0] tag;
    // Cycles from the HOST_SEND's last beat to the first tick, past the start decision
    int gaps[] = '{20, 40, 80, 20, 40, 80};
    cfg.mss = 1223;
    cfg.rec_seq = 0;
    tls_session(cfg, 30);
    open_session(cfg);
    log_plain(other);
    open_session(other);
    log_plain(third);
    open_session(third);
    load_order(192, 54, 64);
    load_order(193, 55, 100);
    // A trigger of another session on the short template's instrument, armed first so
    // that it is the older hit of that tick
    arm_ok(994, 193, short_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(995, 192, other_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Two templates of different lengths, the longer one armed last
    load_order(190, Sid, 133);
    load_order(191, Sid, 173);
    arm_ok(990, 190, short_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(992, 191, long_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    // In the last three rounds the ticks come back to back at the feed's rate, with a tick
    // of another session between them
    foreach (gaps[round]) begin
      longint start = mz_now();
      longint first;
      longint second;
      progress(
          $sformatf(
          "round %0d: HOST_SEND of %0d bytes, ticks %0d cycles later", round, Length, gaps[round]));
      send_message(Sid, 4096, Length, round, tag);
      env.wait_cycles(gaps[round]);

      // The long template's trigger hits first, the short one's 4 cycles later
      if (round < 3) begin
        send_tick(make_tick(long_instr, 64'd1));
        env.wait_cycles(2);
        send_tick(make_tick(short_instr, 64'd1));
      end else begin
        mz_tick burst[3];
        burst[0] = make_tick(long_instr, 64'd1);
        burst[1] = make_tick(other_instr, 64'd1);
        burst[2] = make_tick(short_instr, 64'd1);
        foreach (burst[i]) begin
          burst[i].feed_time = 32'(mz_now());
          env.feed.pending.put(burst[i]);
        end
        while (env.feed.pending.num() > 0) env.wait_cycles(1);
      end
      expect_ok(tag, "HOST_SEND ahead of the fires");
      env.wait_cycles(1000);
      first  = fired_cycle(992, start);
      second = fired_cycle(990, start);
      check(
          first >= 0 && second >= 0 && first < second, $sformatf(
          "the earlier tick's fire leaves first: FIRED of 992 at %0d, of 990 at %0d", first, second
          ));
      env.wait_cycles(1000);
    end
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
