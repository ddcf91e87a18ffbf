// Installs, ACKs and commits that meet at the timer unit

class mz_test_tmr_backlog extends mz_tcp_test;
  localparam int Sessions = 8;
  localparam int FirstSid = 40;
  localparam int Rounds = 6;

  mz_session_cfg configs[Sessions];
  // Sessions installed while the others' ACKs arrive
  mz_session_cfg extra  [Sessions];

  function new(mz_tb_env env);
    super.new(env, "tmr_backlog");
    watchdog_cycles = 600000;
  endfunction

  // Command words of an install, for the model and for one long burst
  function void install_words(mz_session_cfg cfg, logic [15:0] tag, ref logic [127:0] words[$]);
    mz_pkg::cmd_install_w0_t w0 = '0;
    mz_pkg::cmd_install_w1_t w1 = '0;
    mz_pkg::cmd_install_w2_t w2 = '0;
    mz_pkg::cmd_install_w3_t w3 = '0;
    mz_pkg::cmd_install_w6_t w6 = '0;
    mz_pkg::cmd_install_w7_t w7 = '0;
    w0.opcode = mz_pkg::OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.tag = tag;
    w0.sid = 6'(cfg.sid);
    w0.mode = cfg.mode;
    w0.mss = 16'(cfg.mss);
    w0.peer_wscale = 4'(cfg.peer_wscale);
    w0.own_wscale = 4'(cfg.own_wscale);
    w0.cwnd_floor = 8'(cfg.cwnd_floor);
    w1.dst_mac = cfg.peer_mac;
    w1.src_mac = cfg.local_mac;
    w1.ts_recent = cfg.ts_recent;
    w2.src_ip = cfg.local_ip;
    w2.dst_ip = cfg.peer_ip;
    w2.src_port = cfg.local_port;
    w2.dst_port = cfg.peer_port;
    w2.snd_nxt = cfg.snd_nxt;
    w3.rcv_nxt = cfg.rcv_nxt;
    w3.peer_wnd = cfg.peer_wnd;
    w3.rcv_wnd = cfg.rcv_wnd;
    w3.rec_seq = cfg.rec_seq;
    w6.ts_offset = cfg.ts_offset;
    w7.ring_base = cfg.ring_base;
    w7.ring_log2 = 8'(cfg.ring_log2);
    w7.ip_ttl = cfg.ttl;
    w7.ip_tos = cfg.tos;
    w7.ip_id = cfg.ip_id;
    words = {w0, w1, w2, w3, 128'h0, 128'h0, w6, w7};
  endfunction

  // Write a list of commands in one burst, so that they reach the engine back to back
  task command_burst(logic [127:0] commands[$][$]);
    logic [127:0] burst[$];
    logic [ 15:0] strb [$];
    logic [  1:0] resp;
    foreach (commands[i]) begin
      env.model.command(commands[i]);
      foreach (commands[i][j]) begin
        burst.push_back(commands[i][j]);
        strb.push_back(16'hffff);
      end
    end
    env.scoreboard.flush();
    env.host.write_window(20'h00000, burst, strb, resp);
    check(resp == 2'b00, "command burst accepted");
  endtask

  // Install every session in one burst, each with its peer
  task install_all(int round, bit second);
    logic [127:0] commands[$][$];
    int done_before = count_events(mz_pkg::EVT_DONE);
    mz_session_cfg group[Sessions];
    if (second) group = extra;
    else group = configs;
    foreach (group[i]) begin
      logic [127:0] words[$];
      mz_peer_session peer = env.peer.by_sid(group[i].sid);
      logic [15:0] tag = env.host.take_tag();
      group[i].snd_nxt = 32'h3000_0000 + 32'(second) * 32'h4000_0000 + 32'(round) * 32'h0100_0000 +
          32'(i) * 32'h0010_0000;
      if (peer == null) begin
        peer = new(group[i].sid);
        env.peer.sessions.push_back(peer);
      end
      peer.engine_mac = group[i].local_mac;
      peer.peer_mac = group[i].peer_mac;
      peer.engine_ip = group[i].local_ip;
      peer.peer_ip = group[i].peer_ip;
      peer.engine_port = group[i].local_port;
      peer.peer_port = group[i].peer_port;
      peer.ts_on = 1'b0;
      peer.ts_clock = group[i].ts_recent;
      peer.rcv_nxt = group[i].snd_nxt;
      peer.snd_nxt = group[i].rcv_nxt;
      peer.window_bytes = int'(group[i].peer_wnd) << group[i].peer_wscale;
      peer.wscale = group[i].peer_wscale;
      peer.closed = 1'b0;
      peer.unacked_segments = 0;
      install_words(group[i], tag, words);
      commands.push_back(words);
    end
    command_burst(commands);
    wait_events(mz_pkg::EVT_DONE, done_before + Sessions, 20000);
  endtask

  task hand_back_all(bit second);
    logic [127:0] commands[$][$];
    int handbacks_before = count_events(mz_pkg::EVT_HANDBACK);
    mz_session_cfg group[Sessions];
    if (second) group = extra;
    else group = configs;
    foreach (group[i]) begin
      mz_pkg::cmd_handback_t word = '0;
      word.opcode = mz_pkg::OP_SESS_HANDBACK;
      word.words = 8'd1;
      word.tag = env.host.take_tag();
      word.sid = 6'(group[i].sid);
      commands.push_back({word});
    end
    command_burst(commands);
    wait_events(mz_pkg::EVT_HANDBACK, handbacks_before + Sessions, 40000);
  endtask

  // Put frames on the receive port back to back, one beat a cycle with no gap. The port
  // takes a beat every cycle, so this is within the interface, though faster than the line.
  task frames_back_to_back(mz_bytes_t frames[$]);
    while (env.mac_rx.backlog() > 0 || env.mac_rx.vif.tvalid) env.wait_cycles(1);
    foreach (frames[n]) begin
      mz_frame frame = new();
      int beats = (frames[n].size() + 7) / 8;
      frame.data  = frames[n];
      frame.index = env.mac_rx.queued;
      env.mac_rx.queued++;
      frame.first_beat_cycle = mz_now() + 1;
      for (int beat = 0; beat < beats; beat++) begin
        logic [63:0] data = '0;
        logic [ 7:0] keep = '0;
        for (int lane = 0; lane < 8; lane++) begin
          if (beat * 8 + lane < frame.size()) begin
            data[lane*8+:8] = frame.data[beat*8+lane];
            keep[lane] = 1'b1;
          end
        end
        env.mac_rx.vif.tdata  <= data;
        env.mac_rx.vif.tkeep  <= keep;
        env.mac_rx.vif.tvalid <= 1'b1;
        env.mac_rx.vif.tlast  <= (beat == beats - 1);
        env.mac_rx.vif.tuser  <= 1'b0;
        @(posedge env.mac_rx.vif.clk);
      end
      frame.last_beat_cycle = mz_now() - 1;
      env.mac_rx.frames_sent++;
      env.mac_rx.history.push_back(frame);
      env.pcap.write(frame.data, frame.first_beat_cycle);
      env.model.rx_frame(frame);
      env.scoreboard.flush();
    end
    env.mac_rx.idle();
  endtask

  // Pure ACKs of every session for all it has sent
  task ack_all();
    mz_bytes_t frames[$];
    mz_bytes_t empty;
    foreach (configs[i]) begin
      mz_peer_session peer = env.peer.by_sid(configs[i].sid);
      peer.last_ack_sent = peer.rcv_nxt;
      peer.unacked_segments = 0;
      frames.push_back(env.peer.make_frame(peer, TcpFlagAck, empty, peer.snd_nxt));
    end
    frames_back_to_back(frames);
  endtask

  task body();
    mz_patch_cfg patches[$];
    logic [15:0] tag;
    mz_bytes_t body_bytes;
    int tick_cycles = 100;
    int rounds = Rounds;
    int offset_first = 5;
    int offset_step = 13;
    int install_offset = 20;
    void'($value$plusargs("TMR_TICK=%d", tick_cycles));
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("ACK_OFFSET=%d", offset_first));
    void'($value$plusargs("ACK_OFFSET_STEP=%d", offset_step));
    void'($value$plusargs("INSTALL_OFFSET=%d", install_offset));
    foreach (configs[i]) begin
      configs[i] = new(FirstSid + i);
      configs[i].mss = 536;
      configs[i].cwnd_floor = 200;
      log_plain(configs[i]);
      extra[i] = new(FirstSid + Sessions + i);
    end
    // Frames leave back to back at a beat a cycle, so that commits come as close as they can
    env.mac_tx.pace_enable = $test$plusargs("PACE");
    // Short timer ticks keep the timer unit's sweep busy for most of the run
    write_reg(12'h020, 32'(tick_cycles));

    for (int round = 0; round < rounds; round++) begin
      progress($sformatf("round %0d: %0d installs in one burst", round, Sessions));
      install_all(round, 1'b0);

      // One-byte fires on every session from one tick, so that the frames commit back to back
      if (round == 0) begin
        body_bytes = {8'h41};
        foreach (configs[i]) begin
          template_load(180 + i, configs[i].sid, body_bytes, patches, 256 * (180 + i) % 32768, tag);
          expect_ok(tag, "TMPL_LOAD of a one-byte template");
        end
      end
      foreach (configs[i])
      arm_ok(970 + i, 180 + i, 32'h00eb0000 + 32'(round), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);

      // A host segment on every session waits for its ACK
      foreach (configs[i]) env.peer.suspend_acks(configs[i].sid, 1'b1);
      foreach (configs[i]) send_message(configs[i].sid, 1024 + 128 * i, 60, i, tag);
      env.wait_cycles(600);

      // The fires commit back to back while the ACKs arrive back to back
      progress($sformatf(
               "round %0d: %0d fires of one tick, ACKs %0d cycles later",
               round,
               Sessions,
               offset_first + offset_step * round
               ));
      send_tick(make_tick(32'h00eb0000 + 32'(round), 64'd1));
      env.wait_cycles(offset_first + offset_step * round);

      // Other sessions are installed while the ACKs arrive
      fork
        ack_all();
        begin
          env.wait_cycles(install_offset);
          install_all(round, 1'b1);
        end
      join
      env.wait_cycles(400);
      ack_all();
      foreach (configs[i]) env.peer.suspend_acks(configs[i].sid, 1'b0);
      env.wait_cycles(600);
      check(count_events(mz_pkg::EVT_FIRED) == Sessions * (round + 1), $sformatf(
            "%0d fires after round %0d, saw %0d",
            Sessions * (round + 1),
            round,
            count_events(
                mz_pkg::EVT_FIRED
            )
            ));
      hand_back_all(1'b0);
      hand_back_all(1'b1);
      drain();
    end
    drain();
    check_capture();
  endtask
endclass
