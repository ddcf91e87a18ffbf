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

  // The engine stopped a message part way: the model learns how far it got
  task cut_model(int sid, int reason, int wire_bytes, logic [15:0] send_tag);
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_model_session session = env.model.sessions[sid];
    logic [31:0] start = session.snd_nxt - 32'(wire_bytes);
    int partial = int'(peer.rcv_nxt - start);
    logic [7:0] status;
    logic [63:0] detail;
    mz_pkg::cmd_send_t word = '0;
    progress($sformatf("session %0d stopped after %0d of %0d bytes", sid, partial, wire_bytes));
    env.model.forget_done(send_tag);
    env.model.drop_expected(sid);
    session.snd_nxt = peer.rcv_nxt;
    env.model.manual_handback[sid] = 1'b0;
    session.installed = 1'b1;
    env.model.expect_handback(sid, reason, partial);
    done_status(send_tag, status, detail);
    check(status == 8'h0d, $sformatf("cut HOST_SEND completes with HANDED_BACK, saw 0x%02x", status
          ));
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = send_tag;
    env.model.expect_done(word, mz_pkg::ST_HANDED_BACK, 64'(partial), '1, "cut HOST_SEND");
    env.scoreboard.flush();
  endtask

  task body();
    mz_session_cfg fin_cfg = new(26);
    mz_session_cfg rst_cfg = new(27);
    mz_session_cfg drain_cfg = new(28);
    mz_session_cfg idle_cfg = new(29);
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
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
    wait_events(mz_pkg::EVT_HANDBACK, 1, 5000);
    env.peer.suspend_acks(26, 1'b0);
    env.peer.flush_acks();
    check(env.peer.by_sid(26).rcv_nxt == fin_cfg.snd_nxt + 4022,
          "the whole record reached the peer");

    // RST after the first segment: the engine stops at once
    progress("RST during a three-segment TLS record");
    env.model.manual_handback[27] = 1'b1;
    start_message(27, 4000, tag);
    for (int i = 0; i < 3000 && env.peer.by_sid(27).whole_segments == 0; i++) env.wait_cycles(1);
    env.peer.send_rst(27);
    env.wait_cycles(300);
    cut_model(27, 1, 4022, tag);
    wait_events(mz_pkg::EVT_HANDBACK, 2, 5000);

    // Host handback while the window holds the message: the drain limit ends it
    progress("host handback of a message stalled by the window, drain limit 50 ticks");
    write_reg(12'h04c, 32'd50);
    env.peer.suspend_acks(28, 1'b1);
    start_message(28, 6000, tag);
    for (int i = 0; i < 3000 && env.peer.by_sid(28).whole_segments < 2; i++) env.wait_cycles(1);
    begin
      logic [15:0] back;
      mz_pkg::cmd_handback_t word = '0;
      back = env.host.take_tag();
      word.opcode = mz_pkg::OP_SESS_HANDBACK;
      word.words = 8'd1;
      word.tag = back;
      word.sid = 6'd28;
      env.host.command({word});
      env.wait_cycles(80 * 575);
      cut_model(28, 6, 6000, tag);
      env.model.expect_done(word, 8'h00, '0, '0, "SESS_HANDBACK");
      env.scoreboard.flush();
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
