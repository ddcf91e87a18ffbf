// Reset under traffic

class mz_test_reset_traffic extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "reset_traffic");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(20);
    logic [15:0] tag;
    mz_bytes_t message;
    bit ready;
    int cut_before;
    cfg.mss = 1400;
    cfg.peer_wnd = 16'd200;
    open_session(cfg);
    load_order(50, 20, 200);
    arm_ok(150, 50, 32'h00ee0020, 64'd0, 50, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    for (int i = 0; i < 9000; i++) message.push_back(8'(i));
    write_buffer(0, message);
    host_send(20, 0, 9000, 1'b0, tag);
    // A fire goes ahead of a message that has not started, and the HOST_SEND may still
    // be in the command queue, so tick only once the message is on the wire
    for (int i = 0; i < 2000 && !env.mac_tx.vif.tvalid; i++) env.wait_cycles(1);
    for (int i = 0; i < 4; i++) begin
      send_tick(make_tick(32'h00ee0020, 64'd1));
      env.wait_cycles(30);
    end

    // Reset while a frame is on the wire
    progress("waiting for a frame in flight");
    for (int i = 0; i < 20000 && !env.mac_tx.vif.in_frame; i++) env.wait_cycles(1);
    check(env.mac_tx.vif.in_frame, "a frame is in flight before the reset");
    cut_before = env.mac_tx.aborted_frames;
    progress("reset in mid-frame");
    env.apply_reset(8);
    check(env.mac_tx.aborted_frames == cut_before + 1, "the cut frame counts as aborted");
    env.wait_ready(ready);
    check(ready, "engine ready after the second reset");
    write_reg(12'h008, 32'h1);

    // Nothing of the old state is left
    progress("old session, trigger and template are gone");
    host_send(20, 0, 100, 1'b0, tag);
    env.wait_cycles(300);
    send_tick(make_tick(32'h00ee0020, 64'd1));
    env.wait_cycles(300);
    check(count_events(mz_pkg::EVT_FIRED) == 0, "no fire of a trigger armed before the reset");
    check(env.mac_tx.vif.tvalid == 1'b0, "nothing on the wire for the lost session");

    // The engine works again
    progress("install and fire after the reset");
    cfg.peer_wnd = 16'd4000;
    open_session(cfg);
    load_order(50, 20, 200);
    arm_ok(150, 50, 32'h00ee0020, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    send_tick(make_tick(32'h00ee0020, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, 1, 2000);
    drain();
  endtask
endclass
