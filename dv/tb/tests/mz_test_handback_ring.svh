// HANDBACK after the session's ring writes and resend reads

class mz_test_handback_ring extends mz_wire_test;
  function new(mz_tb_env env);
    super.new(env, "handback_ring");
    watchdog_cycles = 600000;
  endfunction

  // Every ring request of the session has finished before the HANDBACK event starts
  function void check_ring_done(mz_session_cfg cfg, mz_event handed);
    int writes = ring_requests(cfg, 1'b0);
    int reads = ring_requests(cfg, 1'b1);
    int open_writes;
    int open_reads;
    if (handed == null) return;
    open_writes = ring_open_at(cfg, 1'b0, handed.cycle);
    open_reads  = ring_open_at(cfg, 1'b1, handed.cycle);
    foreach (env.ddr.write_log[i]) begin
      mz_ddr_burst burst = env.ddr.write_log[i];
      if (burst.addr >= cfg.ring_base && burst.addr < cfg.ring_base + (longint'(1) << cfg.ring_log2))
        progress($sformatf(
                 "ring write 0x%010x of %0d beats at cycle %0d, response at %0d",
                 burst.addr,
                 burst.beats,
                 burst.request_cycle,
                 burst.done_cycle
                 ));
    end
    foreach (env.ddr.read_log[i]) begin
      mz_ddr_burst burst = env.ddr.read_log[i];
      if (burst.addr >= cfg.ring_base && burst.addr < cfg.ring_base + (longint'(1) << cfg.ring_log2))
        progress($sformatf(
                 "ring read 0x%010x of %0d beats at cycle %0d, last beat at %0d",
                 burst.addr,
                 burst.beats,
                 burst.request_cycle,
                 burst.done_cycle
                 ));
    end
    progress(
        $sformatf(
        "HANDBACK at cycle %0d after %0d ring writes and %0d reads", handed.cycle, writes, reads));
    check(open_writes == 0, $sformatf(
          "%0d ring writes of session %0d without their response when the HANDBACK starts",
          open_writes,
          cfg.sid
          ));
    check(
        open_reads == 0, $sformatf(
        "%0d resend reads of session %0d outstanding when the HANDBACK starts", open_reads, cfg.sid
        ));
    // A request issued after the event is outstanding at the event too
    foreach (env.ddr.write_log[i])
    if (env.ddr.write_log[i].addr >= cfg.ring_base &&
        env.ddr.write_log[i].addr < cfg.ring_base + (longint'(1) << cfg.ring_log2))
      check(env.ddr.write_log[i].request_cycle < handed.cycle, $sformatf(
            "ring write at cycle %0d, after the HANDBACK", env.ddr.write_log[i].request_cycle));
  endfunction

  // RST while the third segment of a message is on the wire, with slow write responses
  task reset_case();
    mz_session_cfg cfg = new(27);
    mz_event handed;
    logic [15:0] tag;
    cfg.mss = 1000;
    log_plain(cfg);
    open_session(cfg);
    env.ddr.write_latency_min = 300;
    env.ddr.write_latency_max = 400;
    env.peer.suspend_acks(27, 1'b1);
    progress("HOST_SEND of 6,000 bytes, DDR write responses 300 to 400 cycles late");
    send_message(27, 0, 6000, 1, tag);
    for (
        int i = 0;
        i < 20000 && !(session_frames(27, 1'b1).size() == 2 && env.mac_tx.current != null);
        i++
    )
      env.wait_cycles(1);
    progress("RST in window while the third segment is on the wire");
    env.peer.send_rst(27);
    wait_handback(27, 5000, handed);
    env.wait_cycles(600);
    check_ring_done(cfg, handed);
    env.ddr.write_latency_min = 10;
    env.ddr.write_latency_max = 30;
    drain();
    check_capture();
  endtask

  // A timeout resend whose read is answered with SLVERR on every beat at half rate
  task read_error_case();
    mz_session_cfg cfg = new(28);
    mz_peer_session peer;
    mz_event handed;
    logic [15:0] tag;
    cfg.mss = 1460;
    log_plain(cfg);
    set_timers(4, 500, 100, 100000, 8);
    open_session(cfg);
    peer = env.peer.by_sid(28);
    peer.drop_list.push_back(peer.data_segments);
    progress("HOST_SEND of 1,460 bytes, lost once");
    send_message(28, 0, 1460, 2, tag);
    expect_ok(tag, "HOST_SEND");
    env.wait_cycles(200);
    check(peer.induced.size() == 1, "the segment was lost");
    env.ddr.read_errors_pending = 1;
    env.ddr.read_beat_period = 2;
    env.ddr.read_gap_percent = 0;
    env.model.expect_handback(28, 5, 0);
    env.scoreboard.flush();
    progress("timeout resend read answered with SLVERR at half rate");
    wait_handback(28, 8000, handed);
    env.wait_cycles(600);
    check(ring_requests(cfg, 1'b1) > 0, "the timeout read the segment back");
    check_ring_done(cfg, handed);
    env.ddr.read_beat_period = 1;
    write_reg(12'h060, 32'h4);
    drain();
  endtask

  task body();
    case (part)
      "rst": reset_case();
      "read_error": read_error_case();
      default: check(1'b0, $sformatf("unknown part '%s'", part));
    endcase
  endtask
endclass
