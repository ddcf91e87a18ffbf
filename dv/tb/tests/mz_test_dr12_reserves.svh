// Fire reserves under stalls

class mz_test_dr12_reserves extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dr12_reserves");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg flood = new(12);
    mz_session_cfg firing = new(13);
    mz_session_cfg bulk = new(14);
    mz_tick hit;
    mz_bytes_t message;
    logic [15:0] tag;
    longint latency;
    open_session(flood);
    open_session(firing);
    bulk.peer_wnd = 16'd2000;
    open_session(bulk);
    load_order(110, 13, 200);
    arm_ok(120, 110, 32'h00dc0000, 64'd0, 10, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Small segments from the peer while the host reads no events
    progress("event stream stalled under a receive flood");
    env.scoreboard.loose_rx[12] = 1'b1;
    env.host.evt_stop = 1'b1;
    for (int i = 0; i < 400; i++) begin
      mz_bytes_t payload;
      for (int j = 0; j < 64; j++) payload.push_back(8'(i + j));
      env.peer.send_data(12, payload);
    end
    for (int i = 0; i < 30000 && env.mac_rx.backlog() > 0; i++) env.wait_cycles(1);
    hit = make_tick(32'h00dc0000, 64'd1);
    send_tick(hit);
    env.wait_cycles(100);
    latency = latency_since(hit, 13);
    // Report only a measured figure

    if (latency >= 0)
      $display("FIGURE stalled_events_tick_to_wire_cycles %0d cycles limit 12", latency);
    check(latency >= 0 && latency <= 12, $sformatf(
          "tick to wire %0d cycles with events stalled", latency));
    env.host.evt_stop = 1'b0;
    env.wait_cycles(3000);

    // Ring writes held under host sends
    progress("DDR writes held under host sends");
    for (int i = 0; i < 12000; i++) message.push_back(8'(i * 3));
    write_buffer(16384, message);
    env.ddr.write_stall = 1'b1;
    host_send(14, 16384, 12000, 1'b0, tag);
    env.wait_cycles(3000);
    hit = make_tick(32'h00dc0000, 64'd1);
    send_tick(hit);
    env.wait_cycles(100);
    latency = latency_since(hit, 13);
    // Report only a measured figure

    if (latency >= 0) $display("FIGURE ddr_stall_tick_to_wire_cycles %0d cycles limit 12", latency);
    check(latency >= 0 && latency <= 12, $sformatf(
          "tick to wire %0d cycles with DDR writes held", latency));
    env.ddr.write_stall = 1'b0;
    expect_ok(tag, "HOST_SEND after the stall");
    drain();
    check_capture();
  endtask
endclass
