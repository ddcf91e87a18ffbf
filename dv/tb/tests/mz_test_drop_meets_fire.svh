// Fire taken while a stopped session's segments are dropped

class mz_test_drop_meets_fire extends mz_tcp_test;
  localparam int FireSid = 0;
  localparam int SendSid = 1;
  localparam int Tmpl = 1;
  localparam int Trg = 1;
  localparam logic [31:0] Instr = 32'h0000_8800;
  // The formal size has a host buffer of 1,024 bytes
  localparam bit Formal = mz_pkg::CfgSessions == 4;
  localparam int Length = Formal ? 900 : 3000;
  localparam int Mss = Formal ? 300 : 1000;
  localparam int Offset = Formal ? 64 : 2048;
  // Specification, The fire path: a fire on an idle port reaches the wire within
  // 12 cycles of its tick's last beat
  localparam int TickToWire = 12;

  function new(mz_tb_env env);
    super.new(env, "drop_meets_fire");
    watchdog_cycles = 600000;
  endfunction

  // Tick and wait for its hit's FIRED event
  task fire(longint price, output mz_tick item);
    int fired = fires_of(Trg);
    item = make_tick(Instr, price);
    send_tick(item);
    for (int cycle = 0; cycle < 4000 && fires_of(Trg) == fired; cycle++) env.wait_cycles(1);
    check(fires_of(Trg) > fired, $sformatf("FIRED for the tick of price %0d", price));
  endtask

  function int handbacks();
    int count = 0;
    foreach (env.host.event_log[i])
    if (env.host.event_log[i].etype == mz_pkg::EVT_HANDBACK &&
        int'(env.host.event_log[i].beats[0][21:16]) == SendSid)
      count++;
    return count;
  endfunction

  task body();
    // Cycles from the RST's last beat to the tick's first beat
    int delays[] = '{0, 6, 12, 18, 24, 28, 32, 35, 38, 40, 42, 44, 46, 48, 52, 58, 66, 76};
    mz_session_cfg fire_cfg = new(FireSid);
    mz_patch_cfg no_patches[$];
    mz_bytes_t body_bytes;
    logic [15:0] tag;
    longint worst = -1;
    open_session(fire_cfg);
    log_plain(fire_cfg);
    body_bytes.push_back(8'h41);
    template_load(Tmpl, FireSid, body_bytes, no_patches, 0, tag);
    expect_ok(tag, "TMPL_LOAD of a 1-byte template");
    arm_ok(Trg, Tmpl, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.mac_tx.pace_enable = 1'b0;

    foreach (delays[round]) begin
      mz_session_cfg cfg = new(SendSid);
      int handed = handbacks();
      mz_event done;
      mz_tick first;
      mz_tick second;
      longint latency;
      longint rst_end;
      int rst_index;
      cfg.mss = Mss;
      cfg.snd_nxt = 32'h2000_0000 + 32'(round) * 32'h0100_0000;
      cfg.local_port = 16'd43000 + 16'(round);
      // Each install has its own key log number
      cfg.sid = SendSid + mz_pkg::CfgSessions * round;
      tls_session(cfg, 1);
      cfg.sid = SendSid;
      open_session(cfg);
      env.peer.suspend_acks(SendSid, 1'b0);

      // The message's segments wait in both slots while they are sealed, and
      // the RST stops the session before the first one starts
      send_message(SendSid, Offset, Length, round, tag);
      rst_index = env.mac_rx.queued;
      env.peer.suspend_acks(SendSid, 1'b1);
      env.peer.send_rst(SendSid);
      rst_end = rx_end_cycle(rst_index);
      while (rst_end < 0) begin
        env.wait_cycles(1);
        rst_end = rx_end_cycle(rst_index);
      end
      if (mz_now() < rst_end + delays[round])
        env.wait_cycles(int'(rst_end + delays[round] - mz_now()));
      fire(64'(2 * round), first);
      for (int cycle = 0; cycle < 4000 && handbacks() == handed; cycle++) env.wait_cycles(1);
      check(handbacks() > handed, "HANDBACK after the RST");
      wait_done(tag, done);
      drain();

      // A later fire on the quiet engine
      fire(64'(2 * round + 1), second);
      latency = latency_since(second, FireSid);
      progress($sformatf(
               "tick %0d cycles after the RST: next fire %0d cycles after its tick",
               delays[round],
               latency
               ));
      check(latency >= 0 && latency <= TickToWire, $sformatf(
            "fire on a quiet engine %0d cycles after its tick, limit %0d", latency, TickToWire));
      if (latency > worst) worst = latency;
      drain();
    end
    $display("FIGURE drop_meets_fire_tick_to_wire %0d cycles limit %0d", worst, TickToWire);
    check_capture();
  endtask
endclass
