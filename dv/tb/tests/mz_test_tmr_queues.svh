// Commits and ACKs at the timer unit at the rates the ports allow

class mz_test_tmr_queues extends mz_wire_test;
  function new(mz_tb_env env);
    super.new(env, "tmr_queues");
    watchdog_cycles = 800000;
  endfunction

  // Fires of back-to-back ticks with the MAC taking every beat
  task fires();
    mz_session_cfg cfg = new(23);
    log_plain(cfg);
    open_session(cfg);
    plain_template(91, 23, 30, 60000);
    arm_ok(230, 91, 32'h00c1_0023, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.mac_tx.pace_enable = 1'b0;
    progress("30 ticks back to back");
    repeat (30) send_tick(make_tick(32'h00c1_0023, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, 30, 4000);
    drain();
    check(fires_of(230) == 30, $sformatf("%0d of 30 fires", fires_of(230)));
    check_capture();
  endtask

  // Host segments of 64 bytes, each acknowledged as it arrives
  task host();
    mz_session_cfg cfg = new(24);
    logic [15:0] tag;
    cfg.mss = 64;
    cfg.cwnd_floor = 255;
    cfg.peer_wscale = 4;
    cfg.peer_wnd = 16'hffff;
    cfg.ring_log2 = 16;
    log_plain(cfg);
    open_session(cfg);
    env.mac_tx.pace_enable = 1'b0;
    for (int round = 0; round < 4; round++) begin
      progress($sformatf("message %0d of 60 segments, one ACK a segment", round));
      send_message(24, 4096 * round, 60 * 64, round, tag);
      expect_ok(tag, "HOST_SEND of 60 segments");
    end
    drain();
    check(env.peer.by_sid(24).rcv_nxt == env.model.snd_nxt_of(24), "the peer holds every byte");
    check_capture();
  endtask

  // Partial ACKs after a fast retransmit, every 30 and every 40 cycles
  task acks();
    int gaps[2] = '{30, 40};
    foreach (gaps[n]) begin
      mz_session_cfg cfg = new(25 + n);
      logic [15:0] tag;
      cfg.mss = 64;
      cfg.cwnd_floor = 255;
      cfg.peer_wscale = 4;
      cfg.peer_wnd = 16'hffff;
      cfg.ring_log2 = 16;
      log_plain(cfg);
      open_session(cfg);
      progress($sformatf("partial ACKs every %0d cycles", gaps[n]));
      recovery_round(cfg, 60 * 64, 60 * 64, gaps[n], gaps[n], tag);
      expect_ok(tag, "HOST_SEND of 60 segments");
      drain();
      check(env.peer.by_sid(25 + n).rcv_nxt == env.model.snd_nxt_of(25 + n),
            "the peer holds every byte");
    end
    check_capture();
  endtask

  task body();
    case (part)
      "fires": fires();
      "host":  host();
      "acks":  acks();
      default: check(1'b0, $sformatf("unknown part '%s'", part));
    endcase
  endtask
endclass
