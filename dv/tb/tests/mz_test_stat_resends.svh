// RESENDS counter after a timeout resend

class mz_test_stat_resends extends mz_recovery_test;
  localparam int Sid = 9;
  localparam int TickCycles = 4;
  localparam int RtoInit = 500;
  localparam int RtoMin = 200;
  localparam int RtoMax = 100000;
  localparam int Retries = 8;
  localparam int MessageLen = 100;
  localparam logic [11:0] RegResends = 12'h114;

  function new(mz_tb_env env);
    super.new(env, "stat_resends");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] tag;
    logic [31:0] first_seq;
    int resends;
    int resends_before;
    set_timers(TickCycles, RtoInit, RtoMin, RtoMax, Retries);
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    read_stat(RegResends, resends_before);

    // Lose the first arrival of the message's segment
    first_seq = env.model.snd_nxt_of(Sid);
    progress($sformatf("message of %0d bytes at 0x%08x, first copy lost", MessageLen, first_seq));
    peer.drop_list.push_back(peer.data_segments);
    send_message(Sid, 0, MessageLen, 3, tag);
    expect_ok(tag, "HOST_SEND of the message");
    for (int i = 0; i < 100000 && peer.rcv_nxt != first_seq + 32'(MessageLen); i++)
      env.wait_cycles(1);
    check(peer.rcv_nxt == first_seq + 32'(MessageLen), $sformatf(
          "peer holds up to 0x%08x, expected 0x%08x", peer.rcv_nxt, first_seq + 32'(MessageLen)));
    foreach (peer.induced[i]) env.keylog.induced(Sid, peer.induced[i]);
    drain();

    // Compare the counters with the resends the model saw
    read_stat(RegResends, resends);
    progress(
        $sformatf(
        "RESENDS moved by %0d, model resends %0d", resends - resends_before, env.model.resends_whole
        ));
    check(env.model.resends_whole == 1, $sformatf(
          "the timeout resent the segment once, saw %0d", env.model.resends_whole));
    check(resends - resends_before == env.model.resends_whole, $sformatf(
          "RESENDS moved by %0d, %0d resent segments left whole",
          resends - resends_before,
          env.model.resends_whole
          ));
    check_capture();
  endtask
endclass
