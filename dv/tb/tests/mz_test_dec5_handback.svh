// Handback during a message

class mz_test_dec5_handback extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dec5_handback");
    watchdog_cycles = 600000;
  endfunction

  task start_message(int sid, int bytes, output logic [15:0] tag);
    mz_bytes_t message;
    for (int i = 0; i < bytes; i++) message.push_back(8'(i + sid));
    write_buffer(4096 * (sid - 26), message);
    host_send(sid, 4096 * (sid - 26), bytes, 1'b0, tag);
  endtask

  // The cut HOST_SEND and the HANDBACK, from the model, against the bytes the peer holds
  task check_cut(int sid, logic [31:0] start, longint unsigned record, logic [15:0] send_tag);
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_event handed;
    mz_event done;
    for (int i = 0; i < 80000 && handed == null; i++) begin
      foreach (env.host.event_log[j])
      if (env.host.event_log[j].etype == mz_pkg::EVT_HANDBACK &&
            int'(env.host.event_log[j].beats[0][21:16]) == sid)
        handed = env.host.event_log[j];
      if (handed == null) env.wait_cycles(1);
    end
    check(handed != null, $sformatf("HANDBACK of session %0d", sid));
    wait_done(send_tag, done);
    if (handed == null || done == null) return;
    progress($sformatf(
             "session %0d stopped after %0d bytes, HANDBACK partial_bytes %0d",
             sid,
             peer.rcv_nxt - start,
             handed.beats[1][111:96]
             ));
    check(handed.beats[1][111:96] == 16'(peer.rcv_nxt - start),
          "partial_bytes counts the bytes the peer holds");
    check(handed.beats[0][63:32] == peer.rcv_nxt, "HANDBACK snd_nxt ends at the last byte sent");
    check(handed.beats[1][63:0] == record, $sformatf(
          "HANDBACK rec_seq %0d counts the cut record, expected %0d", handed.beats[1][63:0], record
          ));
    check(
        done.beats[0][47:40] == mz_pkg::ST_HANDED_BACK && done.beats[0][127:64] == 64'(
          peer.rcv_nxt - start),
        "cut HOST_SEND completes with HANDED_BACK and the bytes sent");
  endtask

  task body();
    mz_session_cfg fin_cfg = new(26);
    mz_session_cfg rst_cfg = new(27);
    mz_session_cfg drain_cfg = new(28);
    mz_session_cfg idle_cfg = new(29);
    logic [15:0] tag;
    fin_cfg.rec_seq = 0;
    fin_cfg.mss = 1448;
    tls_session(fin_cfg, 6);
    open_session(fin_cfg);
    rst_cfg.rec_seq = 0;
    rst_cfg.mss = 1448;
    tls_session(rst_cfg, 7);
    open_session(rst_cfg);
    drain_cfg.peer_wscale = 0;
    drain_cfg.peer_wnd = 16'd2000;
    open_session(drain_cfg);
    open_session(idle_cfg);

    // FIN after the first of three segments: the record still completes
    progress("FIN during a three-segment TLS record");
    env.peer.suspend_acks(26, 1'b1);
    start_message(26, 4000, tag);
    for (int i = 0; i < 3000 && env.peer.by_sid(26).whole_segments == 0; i++) env.wait_cycles(1);
    env.peer.send_fin(26);
    expect_ok(tag, "HOST_SEND cut by FIN");
    expect_drain_ack(26);
    env.wait_cycles(500);
    check(count_events(mz_pkg::EVT_HANDBACK) == 0,
          "no HANDBACK before the peer acknowledges the record");
    env.peer.suspend_acks(26, 1'b0);
    env.peer.flush_acks();
    wait_events(mz_pkg::EVT_HANDBACK, 1, 5000);
    check(env.peer.by_sid(26).rcv_nxt == fin_cfg.snd_nxt + 4022,
          "the whole record reached the peer");

    // RST after the first segment: the engine stops at once, and the record counts as consumed
    progress("RST during a three-segment TLS record");
    begin
      logic [31:0] start = env.model.snd_nxt_of(27);
      longint unsigned record = env.model.sessions[27].rec_seq + 1;
      start_message(27, 4000, tag);
      for (int i = 0; i < 3000 && env.peer.by_sid(27).whole_segments == 0; i++) env.wait_cycles(1);
      env.peer.send_rst(27);
      check_cut(27, start, record, tag);
    end

    // Host handback while the window holds the message: the drain limit ends it
    progress("host handback of a message stalled by the window, drain limit 50 ticks");
    write_reg(12'h04c, 32'd50);
    env.peer.suspend_acks(28, 1'b1);
    start_message(28, 6000, tag);
    for (int i = 0; i < 3000 && env.peer.by_sid(28).whole_segments < 2; i++) env.wait_cycles(1);
    begin
      logic [15:0] back;
      logic [31:0] start = env.model.snd_nxt_of(28) - 32'd6000;
      mz_pkg::cmd_handback_t word = '0;
      back = env.host.take_tag();
      word.opcode = mz_pkg::OP_SESS_HANDBACK;
      word.words = 8'd1;
      word.tag = back;
      word.sid = 6'd28;
      env.host.command({word});
      env.model.hand_back(28, mz_pkg::HB_DRAIN_LIMIT);
      env.model.expect_done(word, 8'h00, '0, '0, "SESS_HANDBACK");
      env.scoreboard.flush();
      check_cut(28, start, env.model.sessions[28].rec_seq, tag);
    end
    wait_events(mz_pkg::EVT_HANDBACK, 3, 5000);

    // Keepalive probes go unanswered
    progress("keepalive failure on an idle session");
    env.peer.suspend_acks(29, 1'b1);
    write_reg(12'h038, 32'd20);
    write_reg(12'h03c, 32'd20);
    write_reg(12'h040, 32'd2);
    env.wait_cycles(100 * 575);
    env.model.expect_handback(29, 4, 0);
    env.scoreboard.flush();
    wait_events(mz_pkg::EVT_HANDBACK, 4, 5000);
    write_reg(12'h038, 32'd0);
    drain();
    check_capture();
    run_checker("check_tls.py", {env.run_name, ".pcap ", env.run_name, ".keylog --allow-partial"});
  endtask
endclass
