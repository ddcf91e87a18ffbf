// Fires behind a started message

class mz_test_dec3_fire_wait extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dec3_fire_wait");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg blocked = new(16);
    mz_session_cfg busy = new(17);
    mz_bytes_t message;
    logic [15:0] tag_blocked;
    logic [15:0] tag_busy;
    mz_tick hit;
    longint refused_at = -1;
    blocked.peer_wscale = 0;
    blocked.peer_wnd = 16'd3000;
    blocked.mss = 1000;
    open_session(blocked);
    busy.mss = 1448;
    busy.peer_wnd = 16'd2000;
    open_session(busy);
    load_order(120, 16, 100);
    load_order(121, 17, 100);
    arm_ok(1600, 120, 32'h00e40000, 64'd0, 10, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    for (int i = 0; i < 6; i++)
      arm_ok(1700 + i, 121, 32'h00e50000, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    for (int i = 0; i < 16000; i++) message.push_back(8'(i));
    write_buffer(0, message);

    // A started message stalled by the peer window refuses a fire at once
    progress("fire behind a message blocked by the peer window");
    env.peer.suspend_acks(16, 1'b1);
    host_send(16, 0, 5000, 1'b0, tag_blocked);
    env.wait_cycles(2000);
    hit = make_tick(32'h00e40000, 64'd1);
    send_tick(hit);
    for (int i = 0; i < 200 && refusals_of(1600, 0) == 0; i++) env.wait_cycles(1);
    check(refusals_of(1600, 0) == 1, "REFUSED with PEER_WINDOW");
    progress($sformatf("refused %0d cycles after the tick", mz_now() - hit.last_beat_cycle));
    check(mz_now() - hit.last_beat_cycle < 100, "refused at once, not after a wait");
    env.peer.suspend_acks(16, 1'b0);
    env.peer.flush_acks();
    env.peer.send_ack(env.peer.by_sid(16));

    // Six hits behind a long message: four wait and go stale, two find the queue full
    progress("six hits behind a 16,000-byte message with a 200-cycle wait limit");
    write_reg(12'h048, 32'd200);
    host_send(17, 0, 16000, 1'b0, tag_busy);
    for (int i = 0; i < 5000 && env.peer.by_sid(17).whole_segments == 0; i++) env.wait_cycles(1);
    env.model.fire_queue_room[17] = 4;
    env.model.fire_stale[17] = 1'b1;
    send_tick(make_tick(32'h00e50000, 64'd1));
    env.wait_cycles(1000);
    for (int i = 0; i < 6; i++)
      check(refusals_of(1700 + i, (i < 4) ? 6 : 7) == 1, $sformatf(
            "hit %0d refused with %s", i, (i < 4) ? "STALE" : "QUEUE_FULL"));
    env.model.fire_queue_room[17] = -1;
    env.model.fire_stale[17] = 1'b0;
    expect_ok(tag_blocked, "HOST_SEND behind the window");
    expect_ok(tag_busy, "HOST_SEND of 16,000 bytes");
    drain();
    check_capture();
  endtask
endclass
