// Fires refused for lack of a segment descriptor, then let through by an ACK

class mz_test_refuse_desc extends mz_tcp_test;
  function new(mz_tb_env env);
    super.new(env, "refuse_desc");
    watchdog_cycles = 300000;
  endfunction

  // Fire once and wait for the outcome
  task hit(logic [31:0] instr);
    send_tick(make_tick(instr, 64'd1));
    env.wait_cycles(150);
  endtask

  // Acknowledge a session's bytes up to a sequence number and return the ACK's last beat
  task ack_up_to(int sid, logic [31:0] ack, output longint last_beat);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] received = peer.rcv_nxt;
    int index = env.mac_rx.queued;
    peer.rcv_nxt = ack;
    env.peer.send_ack(peer);
    peer.rcv_nxt = received;
    last_beat = -1;
    for (int i = 0; i < 2000 && last_beat < 0; i++) begin
      env.wait_cycles(1);
      last_beat = rx_end_cycle(index);
    end
    check(last_beat >= 0, $sformatf("session %0d: ACK of 0x%08x sent", sid, ack));
  endtask

  task body();
    mz_session_cfg configs[2];
    configs[0] = new(38);
    configs[1] = new(39);
    configs[1].rec_seq = 0;
    tls_session(configs[1], 9);
    foreach (configs[i]) begin
      if (i == 0) log_plain(configs[i]);
      // A high cwnd floor and a wide window, so that only the descriptors run out
      configs[i].cwnd_floor = 200;
      open_session(configs[i]);
      load_order(178 + i, configs[i].sid, 64);
      arm_ok(964 + 2 * i, 178 + i, 32'h00ea0000 + 32'(i), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      arm_ok(965 + 2 * i, 178 + i, 32'h00ea0100 + 32'(i), 64'd0, 255, mz_pkg::SPEC_NONE, 1'b1,
             mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);

    foreach (configs[i]) begin
      int sid = configs[i].sid;
      int len = 64 + ((i == 0) ? 0 : 22);
      logic [31:0] header_instr = 32'h00ea0000 + 32'(i);
      logic [31:0] none_instr = 32'h00ea0100 + 32'(i);
      longint ack_end;
      mz_tick late;
      progress($sformatf(
               "session %0d: %0d fires take every descriptor with the ACKs held",
               sid,
               mz_pkg::CfgDescPerSession
               ));
      env.peer.suspend_acks(sid, 1'b1);
      for (int n = 0; n < mz_pkg::CfgDescPerSession; n++) hit(header_instr);
      check(fires_of(964 + 2 * i) == mz_pkg::CfgDescPerSession, $sformatf(
            "session %0d: %0d fires, saw %0d", sid, mz_pkg::CfgDescPerSession, fires_of(964 + 2 * i)
            ));

      // No descriptor is left for either kind of fire
      hit(header_instr);
      hit(none_instr);
      check(refusals_of(964 + 2 * i, 8) == 1, $sformatf(
            "session %0d: spec=header fire refused with DESC", sid));
      check(refusals_of(965 + 2 * i, 8) == 1, $sformatf(
            "session %0d: spec=none fire refused with DESC", sid));

      // An ACK of the first segment frees one descriptor. The guide gives no delay for a
      // freed descriptor, so the tick comes 8 cycles after the ACK, as for ring space.
      ack_up_to(sid, configs[i].snd_nxt + 32'(len), ack_end);
      late = make_tick(none_instr, 64'd1);
      while (mz_now() < ack_end + 8 - 2) env.wait_cycles(1);
      send_tick(late);
      check(late.last_beat_cycle - ack_end == 8, $sformatf(
            "tick %0d cycles after the ACK, saw %0d", 8, late.last_beat_cycle - ack_end));
      env.wait_cycles(400);
      check(fires_of(965 + 2 * i) == 1, $sformatf(
            "session %0d: the fire after the ACK left, saw %0d FIRED", sid, fires_of(965 + 2 * i)));

      // The one freed descriptor is taken again
      hit(none_instr);
      check(refusals_of(965 + 2 * i, 8) == 2, $sformatf(
            "session %0d: the next fire refused with DESC again", sid));
      env.peer.suspend_acks(sid, 1'b0);
      env.peer.flush_acks();
      wait_rx_idle();
      hit(header_instr);
      check(fires_of(964 + 2 * i) == mz_pkg::CfgDescPerSession + 1, $sformatf(
            "session %0d: a fire leaves once every segment is acknowledged", sid));
    end
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
