// Go-back-N after three lost segments

class mz_test_gbn_three_drops extends mz_recovery_test;
  localparam int Sid = 30;
  localparam int TickCycles = 100;
  localparam int RtoInit = 60;
  localparam int RtoMin = 40;
  localparam int RtoMax = 1000;
  localparam int Mss = 1000;
  localparam int Segments = 6;
  localparam int FirstDrop = 1;
  localparam int Drops = 3;
  localparam int ResendLimit = 220;

  function new(mz_tb_env env);
    super.new(env, "gbn_three_drops");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] tag;
    logic [31:0] start;
    logic [31:0] lost[$];
    mz_frame resent[$];
    longint worst = -1;
    longint span;
    int span_limit;
    int ack_bytes;
    set_timers(TickCycles, RtoInit, RtoMin, RtoMax, 8);
    cfg.mss = Mss;
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    env.ddr.set_read_latency(100, 160);

    // Lose three segments in a row; two duplicate ACKs are too few for a fast retransmit
    progress($sformatf(
             "message of %0d segments loses segments %0d to %0d",
             Segments,
             FirstDrop,
             FirstDrop + Drops - 1
             ));
    for (int i = 0; i < Drops; i++) peer.drop_list.push_back(peer.data_segments + FirstDrop + i);
    start = env.model.snd_nxt_of(Sid);
    send_message(Sid, 0, Segments * Mss, 1, tag);
    expect_ok(tag, "HOST_SEND of the message");
    for (int i = 0; i < 100000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++)
      env.wait_cycles(1);
    check_stream(Sid, "after one timeout");
    check(peer.induced.size() == Drops, $sformatf(
          "%0d segments lost, saw %0d", Drops, peer.induced.size()));
    lost = peer.induced;
    foreach (lost[i]) env.keylog.induced(Sid, lost[i]);

    // Every lost segment goes exactly twice, every other one once
    for (int i = 0; i < Segments; i++) begin
      logic [31:0] seq = start + 32'(i * Mss);
      mz_frame_q copies = frames_at(Sid, seq);
      bit dropped = (i >= FirstDrop && i < FirstDrop + Drops);
      check(copies.size() == (dropped ? 2 : 1), $sformatf(
            "segment %0d at 0x%08x sent %0d times, expected %0d",
            i,
            seq,
            copies.size(),
            dropped ? 2 : 1
            ));
      if (dropped && copies.size() == 2) resent.push_back(copies[1]);
    end
    check(env.scoreboard.resends == Drops, $sformatf(
          "%0d resends, saw %0d", Drops, env.scoreboard.resends));
    if (resent.size() != Drops) return;

    // Each ACK below the recovery point starts the next resend
    for (int i = 1; i < Drops; i++) begin
      mz_frame ack = peer_ack_of(Sid, lost[i], resent[i-1].last_beat_cycle);
      longint  delay;
      check(ack != null, $sformatf("the peer acknowledged up to 0x%08x", lost[i]));
      if (ack == null) continue;
      delay = resent[i].first_valid_cycle - ack.last_beat_cycle;
      ack_bytes = ack.size();
      progress($sformatf("resend of 0x%08x %0d cycles after the ACK", lost[i], delay));
      check(delay >= 0 && delay <= ResendLimit, $sformatf(
            "resend of 0x%08x %0d cycles after its ACK, limit %0d", lost[i], delay, ResendLimit));
      if (delay > worst) worst = delay;
    end

    // From the timeout's resend to the last one: each step is a resend on the wire, the
    // peer's ACK and the resend limit, so a second timeout cannot fit
    span = resent[Drops-1].first_valid_cycle - resent[0].first_valid_cycle;
    span_limit = (Drops - 1) *
        (ResendLimit + wire_cycles(resent[0].size()) + wire_cycles(ack_bytes) + 4);
    progress($sformatf(
             "timeout resend at cycle %0d, last resend %0d cycles later",
             resent[0].first_valid_cycle,
             span
             ));
    check(span <= span_limit, $sformatf(
          "last resend %0d cycles after the timeout's, limit %0d", span, span_limit));
    $display("FIGURE gbn_timeout_to_last_resend_cycles %0d cycles limit %0d", span, span_limit);
    if (worst >= 0)
      $display("FIGURE gbn_ack_to_resend_cycles %0d cycles limit %0d", worst, ResendLimit);
    check(aborted_frames(Sid) == 0, "no resend ran dry");
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
