// MAC backpressure test

class mz_test_mac_backpressure extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "mac_backpressure");
    watchdog_cycles = 600000;
  endfunction

  task body();
    logic [15:0] tag;
    mz_bytes_t message;
    for (int sid = 10; sid < 13; sid++) begin
      mz_session_cfg cfg = new(sid);
      cfg.vlan_on = (sid == 11);
      cfg.ts_on = (sid != 12);
      cfg.mss = 536;
      cfg.peer_wnd = 16'd1000;
      open_session(cfg);
      load_order(sid, sid, 100 + 40 * (sid - 10));
      arm_ok(sid, sid, 32'h00ab0000, 64'd0, 20, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    end
    env.mac_tx.stall_percent = 50;
    // The peer of session 11 acknowledges every second segment only
    env.peer.delay_acks(11, 1'b1);

    // A host message in the buffer
    for (int i = 0; i < 3000; i++) message.push_back(8'(i * 13 + 1));
    write_buffer(32768, message);

    progress("ticks and a 3000-byte host send under 50% backpressure");
    host_send(11, 32768, 3000, 1'b0, tag);
    // A fire goes ahead of a message that has not started, and the HOST_SEND may still
    // be in the command queue, so tick only once the message is on the wire
    for (int i = 0; i < 2000 && !env.mac_tx.vif.tvalid; i++) env.wait_cycles(1);
    // Pace the ticks so that no session queues more than two fires: the queue limit
    // refuses hits by timing, which the model does not predict
    for (int i = 0; i < 12; i++) begin
      for (int cycle = 0; cycle < 20000; cycle++) begin
        if (fires_of(10) >= i - 1 && fires_of(11) >= i - 1 && fires_of(12) >= i - 1) break;
        env.wait_cycles(1);
      end
      send_tick(make_tick(32'h00ab0000, 64'd1));
      env.wait_cycles(env.prng.range(80, 10));
    end
    wait_events(mz_pkg::EVT_FIRED, 36, 40000);
    expect_ok(tag, "HOST_SEND under backpressure");
    env.mac_tx.stall_percent = 0;
    env.peer.flush_acks();
    drain();
    check(env.mac_tx.aborted_frames == 0, "no frame aborted");
    check_capture();
  endtask
endclass
