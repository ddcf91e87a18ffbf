// Keepalive probes and handback

class mz_test_keepalive extends mz_tcp_test;
  localparam int Sid = 46;
  localparam int TickCycles = 100;
  localparam int Idle = 50;
  localparam int Interval = 30;
  localparam int Probes = 3;
  localparam int Slack = 2 * TickCycles + 100;

  function new(mz_tb_env env);
    super.new(env, "keepalive");
    watchdog_cycles = 300000;
  endfunction

  // Next probe after a cycle: a pure ACK with seq snd_una - 1
  task next_probe(longint after, longint expected, string what, output longint seen);
    mz_frame_q probes;
    logic [31:0] seq = env.model.sessions[Sid].snd_una - 32'd1;
    seen = -1;
    for (int cycle = 0; cycle < 4 * (Idle + Interval) * TickCycles && seen < 0; cycle++) begin
      env.wait_cycles(1);
      probes = session_frames(Sid, 1'b0, after);
      if (probes.size() > 0) seen = probes[0].first_valid_cycle;
    end
    check(seen >= 0, $sformatf("%s seen", what));
    if (seen < 0) return;
    begin
      mz_segment segment = mz_parse_frame(probes[0].data);
      check(
          segment.seq == seq && (segment.flags & TcpFlagAck) != 0 &&
                segment.ack == env.model.sessions[Sid].rcv_nxt,
          $sformatf(
          "%s: seq 0x%08x ack 0x%08x flags 0x%02x, expected seq 0x%08x",
          what,
          segment.seq,
          segment.ack,
          segment.flags,
          seq
          ));
    end
    progress($sformatf("%s at cycle %0d, expected %0d", what, seen, expected));
    check(seen >= expected - Slack && seen <= expected + Slack, $sformatf(
          "%s at cycle %0d, expected %0d +- %0d", what, seen, expected, Slack));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] tag;
    longint last_rx;
    longint probe;
    mz_event handed;
    write_reg(12'h020, TickCycles);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);

    // Traffic both ways, then silence
    progress("traffic, then idle");
    send_message(Sid, 0, 300, 1, tag);
    expect_ok(tag, "HOST_SEND of 300 bytes");
    env.peer.send_data(Sid, pattern(200, 2));
    wait_rx_idle();
    write_reg(12'h03c, Interval);
    write_reg(12'h040, Probes);
    write_reg(12'h038, Idle);
    last_rx = env.mac_rx.history[$].last_beat_cycle;

    // An answered probe restarts the idle time
    next_probe(last_rx, last_rx + Idle * TickCycles, "first probe", probe);
    env.peer.send_ack(peer);
    wait_rx_idle();
    last_rx = env.mac_rx.history[$].last_beat_cycle;
    next_probe(last_rx, last_rx + Idle * TickCycles, "probe after the answer", probe);

    // Unanswered probes every interval, then handback
    for (int i = 2; i <= Probes && probe >= 0; i++)
      next_probe(probe, probe + Interval * TickCycles, $sformatf("unanswered probe %0d", i), probe);
    env.model.expect_handback(Sid, 4, 0);
    env.scoreboard.flush();
    wait_handback(Sid, 4 * Interval * TickCycles, handed);
    if (handed != null && probe >= 0) begin
      progress($sformatf("HANDBACK at cycle %0d, last probe at %0d", handed.cycle, probe));
      check(
          handed.cycle >= probe + Interval * TickCycles - Slack &&
                handed.cycle <= probe + Interval * TickCycles + Slack,
          $sformatf(
          "HANDBACK at cycle %0d, expected one interval after the last probe at %0d",
          handed.cycle,
          probe
          ));
    end
    check(session_frames(Sid, 1'b0, probe).size() == 0, "no probe after the last one");
    write_reg(12'h038, 0);
    drain();
    check_capture();
  endtask
endclass
