// Handback drain of a message held by a small window

class mz_test_drain_persist extends mz_recovery_test;
  localparam int Sid = 17;
  localparam int TickCycles = 100;
  localparam int Persist = 20;
  localparam int Mss = 500;
  localparam int Window = 200;
  localparam int Message = 1500;

  function new(mz_tb_env env);
    super.new(env, "drain_persist");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] send_tag;
    logic [15:0] back_tag;
    logic [31:0] start;
    mz_pkg::cmd_handback_t word = '0;
    mz_event handed;
    mz_event sent;
    mz_event back;
    set_timers(TickCycles, 100, 50, 160, 8);
    write_reg(12'h044, Persist);
    cfg.mss = Mss;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(Mss);
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);

    // The first segment fits; every ACK then holds the window at 200 bytes
    progress($sformatf("message of %0d bytes, window %0d after the first segment", Message, Window
             ));
    peer.window_bytes = Window;
    env.model.piece_limit[Sid] = Window;
    start = env.model.snd_nxt_of(Sid);
    send_message(Sid, 0, Message, 6, send_tag);
    wait_segments(Sid, 1, 5000);

    // Ask for the session back while persist sends carry the rest
    back_tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_SESS_HANDBACK;
    word.words = 8'd1;
    word.tag = back_tag;
    word.sid = 6'(Sid);
    env.host.command({word});
    env.model.expect_done(word, mz_pkg::ST_OK, '0, '0, "SESS_HANDBACK");
    env.scoreboard.flush();

    // The peer acknowledges every piece, and the drain ends with the last acknowledgment
    wait_handback(Sid, 100000, handed);
    sent = done_of(send_tag);
    check(sent != null && sent.beats[0][47:40] == 8'h00, "HOST_SEND completes with OK");
    check(sent != null && handed != null && event_index(sent) < event_index(handed),
          "HOST_SEND completes before HANDBACK");
    for (int i = 0; i < 5000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++) env.wait_cycles(1);
    check_stream(Sid, "drained under a small window");
    if (handed != null) begin
      env.model.expect_handback(Sid, mz_pkg::HB_HOST, 0);
      env.scoreboard.flush();
    end
    wait_done(back_tag, back);
    check(back != null && handed != null && event_index(back) > event_index(handed),
          "SESS_HANDBACK completes after the HANDBACK event");
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
