// Ticks held while the hit queue is full behind a full fire pool

// Holds the MAC's ready low while set
class mz_port_stall extends mz_tx_hold;
  bit stalled;

  function new();
    stalled = 1'b0;
  endfunction

  function bit hold(int beat);
    return stalled;
  endfunction
endclass

class mz_test_tick_held extends mz_top_test;
  // Forty hits a tick, two on each of twenty sessions, so that 14 ticks give a session 28
  // segments, below the 30 its descriptors allow (the guide, Retransmission)
  localparam int Sessions = 20;
  localparam int FirstSid = 20;
  localparam int Hits = 40;
  localparam int MaxTicks = 14;
  localparam int FirstTrg = 2000;
  localparam logic [31:0] Instr = 32'h00e6_0020;
  // A tick not taken for this long is held, not paced: the engine takes one every two cycles
  localparam int HeldCycles = 50;

  function new(mz_tb_env env);
    super.new(env, "tick_held");
    watchdog_cycles = 400000;
  endfunction

  task read_ticks_held(output int value);
    logic [31:0] data;
    logic [ 1:0] resp;
    env.host.read_reg(12'h138, data, resp);
    check(resp == 2'b00, "TICK_HOLDS answered OKAY");
    value = int'(data);
  endtask

  task body();
    mz_port_stall stall = new();
    int holds_before;
    int holds_after;
    int holds_end;
    int held_cycles = 0;
    bit counting = 1'b1;
    int sent = 0;
    int order = 0;
    bit held = 1'b0;
    bit all_sent = 1'b0;
    longint offered;

    // Sessions with room for every fire in the window, cwnd and ring
    for (int i = 0; i < Sessions; i++) begin
      mz_session_cfg cfg = new(FirstSid + i);
      cfg.cwnd_floor = 200;
      open_session(cfg);
      load_order(FirstSid + i, FirstSid + i, 64);
    end
    // The fires wait for the port far longer than the default wait limit
    write_reg(12'h048, 32'd1000000);
    progress($sformatf("arming %0d triggers of %0d sessions on one instrument", Hits, Sessions));
    for (int i = 0; i < Hits; i++)
      arm_ok(FirstTrg + i, FirstSid + i % Sessions, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
    env.wait_cycles(500);

    // Stall the port, then offer ticks until one is held
    read_ticks_held(holds_before);

    // Count the cycles in which a tick is offered and not taken, as TICK_HOLDS does
    fork
      while (counting) begin
        env.wait_cycles(1);
        if (env.feed.vif.tvalid && !env.feed.vif.tready) held_cycles++;
      end
    join_none
    env.mac_tx.hold_policy = stall;
    stall.stalled = 1'b1;
    progress("port stalled, ticks of 40 hits at the full tick rate");
    fork
      begin
        for (int t = 0; t < MaxTicks && !held; t++) begin
          send_tick(make_tick(Instr, 64'(t + 1)));
          sent++;
        end
        all_sent = 1'b1;
      end
      begin
        // Watch the tick port for a tick offered and not taken
        int waiting = 0;
        while (!held && sent < MaxTicks) begin
          env.wait_cycles(1);
          if (env.feed.vif.tvalid && !env.feed.vif.tready) waiting++;
          else waiting = 0;
          if (waiting >= HeldCycles) held = 1'b1;
        end
      end
    join_any
    offered = mz_now();
    progress($sformatf("%0d ticks taken, a tick held: %0d", sent, held));
    check(held, $sformatf(
          "a tick is held within %0d ticks of %0d hits while the port is stalled", MaxTicks, Hits));
    read_ticks_held(holds_after);
    check(holds_after > holds_before, $sformatf(
          "TICK_HOLDS moved while the tick was held, %0d to %0d", holds_before, holds_after));
    check(count_events(mz_pkg::EVT_REFUSED) == 0, $sformatf(
          "no hit refused while the queues are full, saw %0d", count_events(mz_pkg::EVT_REFUSED)));

    // Release the port; the held tick is taken and every hit fires
    stall.stalled = 1'b0;
    while (!all_sent) env.wait_cycles(1);
    env.mac_tx.hold_policy = null;
    progress(
        $sformatf(
        "port released %0d cycles after the hold was seen, %0d ticks sent", mz_now() - offered, sent
        ));
    wait_events(mz_pkg::EVT_FIRED, Hits * sent, 60000);
    counting = 1'b0;
    read_ticks_held(holds_end);
    check(holds_end - holds_before == held_cycles, $sformatf(
          "TICK_HOLDS moved by %0d, the tick port held a tick for %0d cycles",
          holds_end - holds_before,
          held_cycles
          ));
    check(count_events(mz_pkg::EVT_REFUSED) == 0, $sformatf(
          "no hit refused, saw %0d REFUSED", count_events(mz_pkg::EVT_REFUSED)));

    // Each tick's hits fire in arming order, and the ticks in turn
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype != mz_pkg::EVT_FIRED) continue;
      check(int'(item.beats[0][35:24]) == FirstTrg + order % Hits, $sformatf(
            "FIRED %0d is trigger %0d, expected %0d",
            order,
            item.beats[0][35:24],
            FirstTrg + order % Hits
            ));
      order++;
    end
    drain();
    check_capture();
  endtask
endclass
