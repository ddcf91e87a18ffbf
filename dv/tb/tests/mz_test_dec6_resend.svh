// Multi-burst fast retransmit

class mz_test_dec6_resend extends mz_top_test;
  longint worst = -1;

  function new(mz_tb_env env);
    super.new(env, "dec6_resend");
    watchdog_cycles = 400000;
  endfunction

  // Drop one segment of a five-segment record and time its resend
  task lose_one(int sid, int latency_first, int latency_second, string what);
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_bytes_t message;
    logic [15:0] tag;
    logic [31:0] lost_seq;
    int dup_before = peer.dup_ack_frames.size();
    longint third_ack = -1;
    longint resent = -1;
    progress(what);
    for (int i = 0; i < 6000; i++) message.push_back(8'(i * 11 + sid));
    write_buffer(8192 * (sid - 30), message);
    peer.drop_list.push_back(peer.data_segments + 1);
    env.ddr.read_latency_script = {latency_first, latency_second};
    host_send(sid, 8192 * (sid - 30), 6000, 1'b0, tag);
    expect_ok(tag, "HOST_SEND with one segment lost");
    for (int i = 0; i < 5000 && peer.held.size() > 0; i++) env.wait_cycles(1);
    env.wait_cycles(200);
    lost_seq = peer.induced[$];
    env.keylog.induced(sid, lost_seq);

    // Third duplicate ACK to the first resent beat
    if (peer.dup_ack_frames.size() >= dup_before + 3) begin
      int index = peer.dup_ack_frames[dup_before+2];
      foreach (env.mac_rx.history[i])
      if (env.mac_rx.history[i].index == index) third_ack = env.mac_rx.history[i].last_beat_cycle;
    end
    foreach (env.mac_tx.history[i]) begin
      mz_segment segment = mz_parse_frame(env.mac_tx.history[i].data);
      if (resent < 0 && env.mac_tx.history[i].first_valid_cycle > third_ack && segment.valid &&
          segment.seq == lost_seq && segment.payload.size() > 0)
        resent = env.mac_tx.history[i].first_valid_cycle;
    end
    check(third_ack >= 0 && resent >= 0, $sformatf("%s: third duplicate ACK and resend seen", what
          ));
    if (third_ack >= 0 && resent >= 0 && resent - third_ack > worst) worst = resent - third_ack;
    check(resent - third_ack <= 220, $sformatf(
          "%s: resend %0d cycles after the third duplicate ACK", what, resent - third_ack));
    check(peer.held.size() == 0 && peer.rcv_nxt == env.model.snd_nxt_of(sid),
          "the peer has every byte");
  endtask

  task body();
    mz_session_cfg long_head = new(30);
    mz_session_cfg short_head = new(31);
    // The second segment of the record crosses a 4 KiB line 64 bytes before its end
    long_head.snd_nxt = 32'h2000_04f0;
    long_head.rec_seq = 0;
    long_head.mss = 1448;
    tls_session(long_head, 0);
    open_session(long_head);
    // Here the second segment crosses 64 bytes after its start
    short_head.snd_nxt = 32'h3000_0a18;
    short_head.rec_seq = 0;
    short_head.mss = 1448;
    tls_session(short_head, 1);
    open_session(short_head);
    lose_one(30, 100, 160, "long first burst, latencies 100 then 160");
    lose_one(31, 160, 100, "short first burst, latencies 160 then 100");
    // Report only a measured figure

    if (worst >= 0) $display("FIGURE retransmit_latency_cycles %0d cycles limit 220", worst);
    check(env.mac_tx.aborted_frames == 0, "no resend ran dry");
    check(env.scoreboard.resends == 2, $sformatf("two resends, saw %0d", env.scoreboard.resends));
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
