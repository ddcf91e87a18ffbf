// One resend after a timeout whose segment ends with the frame

class mz_test_rto_resend_once extends mz_recovery_test;
  localparam int Sid = 3;
  localparam int TickCycles = 100;
  localparam int RtoInit = 60;
  localparam int RtoMin = 40;
  localparam int RtoMax = 1000;
  localparam int Retries = 8;
  // The lost message ends in a short beat, which the frame builder takes in
  // the frame's last cycle when the header carries timestamps
  localparam int LostLen = 506;
  localparam int NextLen = 616;
  // A resend every frame time would fill this many times over
  localparam int QuietCycles = 4000;

  function new(mz_tb_env env);
    super.new(env, "rto_resend_once");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] lost_tag;
    logic [15:0] next_tag;
    logic [31:0] lost_seq;
    logic [31:0] next_seq;
    mz_frame_q lost_copies;
    mz_frame_q next_copies;
    mz_frame ack;
    set_timers(TickCycles, RtoInit, RtoMin, RtoMax, Retries);
    cfg.ts_on = 1'b1;
    cfg.cwnd_floor = 2;
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    env.ddr.set_read_latency(100, 160);

    // Lose the first message; the second draws one duplicate ACK, too few for a fast retransmit
    lost_seq = env.model.snd_nxt_of(Sid);
    next_seq = lost_seq + 32'(LostLen);
    progress($sformatf("message of %0d bytes at 0x%08x is lost", LostLen, lost_seq));
    peer.drop_list.push_back(peer.data_segments);
    send_message(Sid, 0, LostLen, 1, lost_tag);
    send_message(Sid, 4096, NextLen, 2, next_tag);
    expect_ok(lost_tag, "HOST_SEND of the lost message");
    expect_ok(next_tag, "HOST_SEND of the second message");
    for (int i = 0; i < 100000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++)
      env.wait_cycles(1);
    check(peer.rcv_nxt == next_seq + 32'(NextLen), $sformatf(
          "peer holds up to 0x%08x, expected 0x%08x", peer.rcv_nxt, next_seq + 32'(NextLen)));
    check(peer.induced.size() == 1, $sformatf("1 segment lost, saw %0d", peer.induced.size()));
    foreach (peer.induced[i]) env.keylog.induced(Sid, peer.induced[i]);

    // The ACK at the recovery point ends go-back-N, so nothing goes again
    progress($sformatf("waiting %0d cycles after the ACK of everything", QuietCycles));
    env.wait_cycles(QuietCycles);
    ack = peer_ack_of(Sid, next_seq + 32'(NextLen));
    check(ack != null, $sformatf("the peer acknowledged up to 0x%08x", next_seq + 32'(NextLen)));
    lost_copies = frames_at(Sid, lost_seq);
    next_copies = frames_at(Sid, next_seq);
    progress($sformatf(
             "segment 0x%08x sent %0d times, segment 0x%08x %0d times",
             lost_seq,
             lost_copies.size(),
             next_seq,
             next_copies.size()
             ));
    check(lost_copies.size() == 2, $sformatf(
          "lost segment sent %0d times, expected once and one resend", lost_copies.size()));
    check(next_copies.size() == 1, $sformatf(
          "second segment sent %0d times, expected once", next_copies.size()));
    check(env.scoreboard.resends == 1, $sformatf("1 resend, saw %0d", env.scoreboard.resends));
    check(aborted_frames(Sid) == 0, "no resend ran dry");
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
