// Handback of a session whose started message the window holds

class mz_test_sr5_handback_drain extends mz_race_test;
  localparam int TickCycles = 100;
  localparam int DrainLimit = 40;
  localparam int Idle = 30;
  localparam int Interval = 20;
  localparam int Probes = 2;
  localparam int Mss = 500;
  localparam int Message = 1400;
  localparam int Slack = 2 * TickCycles + 300;

  function new(mz_tb_env env);
    super.new(env, "sr5_handback_drain");
    watchdog_cycles = 600000;
  endfunction

  // Start a message whose first segment fits, then shut the window behind it
  task stalled_message(int sid, output logic [15:0] tag, output longint last_rx);
    mz_peer_session peer = env.peer.by_sid(sid);
    int taken = peer.whole_segments;
    env.peer.set_window(sid, Mss);
    wait_rx_idle();
    // The ACK of the first segment carries a zero window
    peer.window_bytes = 0;
    send_message(sid, 16384 * (sid - 44), Message, sid, tag);
    for (int i = 0; i < 5000 && peer.whole_segments == taken; i++) env.wait_cycles(1);
    wait_rx_idle();
    check(peer.whole_segments == taken + 1, $sformatf(
          "session %0d: one segment of the message left, saw %0d", sid, peer.whole_segments - taken
          ));
    last_rx = env.mac_rx.history[$].last_beat_cycle;
  endtask

  // Take back the model's HANDBACK of a session, which it predicts at the FIN
  function void forget_handback(int sid);
    int index = 0;
    while (index < env.model.events.size()) begin
      if (env.model.events[index].etype == mz_pkg::EVT_HANDBACK &&
          env.model.events[index].key == sid)
        env.model.events.delete(index);
      else index++;
    end
  endfunction

  // The model learns that the engine cut the message after the bytes the peer holds
  function void cut(int sid, int reason, logic [15:0] send_tag);
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_model_session session = env.model.sessions[sid];
    int partial = int'(peer.rcv_nxt - (session.snd_nxt - 32'(wire_len(Message))));
    progress($sformatf("session %0d: model cut after %0d bytes, reason %0d", sid, partial, reason));
    forget_handback(sid);
    env.model.forget_done(send_tag);
    env.model.drop_expected(sid);
    session.snd_nxt   = peer.rcv_nxt;
    session.installed = 1'b1;
    env.model.expect_handback(sid, reason, partial);
    env.scoreboard.flush();
  endfunction

  // The cut HOST_SEND completes with HANDED_BACK
  task cut_done(int sid, logic [15:0] send_tag, int partial);
    logic [7:0] status;
    logic [63:0] detail;
    mz_pkg::cmd_send_t word = '0;
    done_status(send_tag, status, detail);
    check(status == mz_pkg::ST_HANDED_BACK, $sformatf(
          "session %0d: cut HOST_SEND completes with HANDED_BACK, saw 0x%02x", sid, status));
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = send_tag;
    env.model.expect_done(word, mz_pkg::ST_HANDED_BACK, 64'(partial), '1, "cut HOST_SEND");
    env.scoreboard.flush();
  endtask

  // HANDBACK of a session within a span of cycles
  task expect_handback_at(int sid, int reason, int partial, longint earliest, longint latest,
                          string what);
    mz_event item;
    wait_handback(sid, int'(latest - mz_now()) + Slack, item);
    if (item == null) return;
    progress($sformatf(
             "%s: %s at cycle %0d, expected %0d to %0d",
             what,
             item.describe(),
             item.cycle,
             earliest,
             latest
             ));
    check(item.beats[0][27:24] == reason, $sformatf(
          "%s: reason %0d, expected %0d", what, item.beats[0][27:24], reason));
    check(item.beats[1][111:96] == partial, $sformatf(
          "%s: partial_bytes %0d, expected %0d", what, item.beats[1][111:96], partial));
    check(item.cycle >= earliest - Slack && item.cycle <= latest + Slack, $sformatf(
          "%s: HANDBACK at cycle %0d, expected %0d to %0d", what, item.cycle, earliest, latest));
  endtask

  task body();
    mz_session_cfg keep = new(44);
    mz_session_cfg fin = new(45);
    mz_session_cfg host = new(46);
    mz_session_cfg opened = new(47);
    mz_session_cfg list[4] = '{keep, fin, host, opened};
    logic [15:0] tag;
    longint last_rx;
    longint sent;
    write_reg(12'h020, TickCycles);
    write_reg(12'h044, 100000);
    write_reg(12'h04c, DrainLimit);
    foreach (list[i]) begin
      list[i].peer_wscale = 0;
      list[i].peer_wnd = 16'd4000;
      list[i].mss = Mss;
      session_mode(list[i], i);
      open_session(list[i]);
    end

    // FIN while the window stays shut: the drain limit ends the handback
    progress("FIN while the window holds a started message");
    stalled_message(45, tag, last_rx);
    env.peer.send_fin(45);
    wait_rx_idle();
    sent = env.mac_rx.history[$].last_beat_cycle;
    cut(45, mz_pkg::HB_DRAIN_LIMIT, tag);
    expect_handback_at(45, mz_pkg::HB_DRAIN_LIMIT, Mss, sent + DrainLimit * TickCycles,
                       sent + DrainLimit * TickCycles, "FIN with the window shut");
    cut_done(45, tag, Mss);

    // Host handback while the window stays shut
    progress("SESS_HANDBACK while the window holds a started message");
    stalled_message(46, tag, last_rx);
    begin
      logic [15:0] back;
      mz_pkg::cmd_handback_t word = '0;
      mz_event done;
      back = env.host.take_tag();
      word.opcode = mz_pkg::OP_SESS_HANDBACK;
      word.words = 8'd1;
      word.tag = back;
      word.sid = 6'd46;
      sent = mz_now();
      env.host.command({word});
      cut(46, mz_pkg::HB_DRAIN_LIMIT, tag);
      env.model.expect_done(word, mz_pkg::ST_OK, '0, '0, "SESS_HANDBACK");
      expect_handback_at(46, mz_pkg::HB_DRAIN_LIMIT, Mss, sent + DrainLimit * TickCycles,
                         sent + DrainLimit * TickCycles, "SESS_HANDBACK with the window shut");
      cut_done(46, tag, Mss);
      wait_done(back, done);
      check(done != null && done.cycle >= handback_event(46).cycle,
            "SESS_HANDBACK completes after the HANDBACK event");
    end

    // FIN, then the window opens within the limit: the message finishes
    progress("FIN, then the window opens before the drain limit");
    stalled_message(47, tag, last_rx);
    env.peer.send_fin(47);
    wait_rx_idle();
    env.wait_cycles(DrainLimit * TickCycles / 2);
    check(handback_event(47) == null, "no HANDBACK while the message drains");

    // The session drains until the peer has acknowledged the whole message
    forget_handback(47);
    env.model.sessions[47].installed = 1'b1;
    env.peer.set_window(47, 4000);
    expect_ok(tag, "HOST_SEND finished after the FIN");
    wait_rx_idle();
    env.model.expect_handback(47, mz_pkg::HB_FIN, 0);
    env.scoreboard.flush();
    wait_events(mz_pkg::EVT_HANDBACK, 3, 5000);
    check_stream(47, "message finished after the FIN");

    // Keepalive failure stops at once, without waiting for the drain limit; every other
    // session is handed back by now, since the keepalive timer covers them all
    progress("keepalive failure while the window holds a started message");
    write_reg(12'h04c, 100000);
    write_reg(12'h03c, Interval);
    write_reg(12'h040, Probes);
    stalled_message(44, tag, last_rx);
    write_reg(12'h038, Idle);
    cut(44, mz_pkg::HB_KEEPALIVE, tag);
    expect_handback_at(44, mz_pkg::HB_KEEPALIVE, Mss,
                       last_rx + (Idle + (Probes - 1) * Interval) * TickCycles,
                       last_rx + (Idle + (Probes + 1) * Interval) * TickCycles, "keepalive");
    cut_done(44, tag, Mss);
    write_reg(12'h038, 0);
    drain();
    check_capture();
    if (tls_mode)
      run_checker("check_tls.py", {env.run_name, ".pcap ", env.run_name, ".keylog --allow-partial"
                  });
  endtask
endclass
