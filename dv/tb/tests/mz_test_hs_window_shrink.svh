// Window shrink and a lost middle segment inside one TLS record

class mz_test_hs_window_shrink extends mz_tls_send_test;
  localparam int Mss = 1000;
  localparam int Message = 2800;
  localparam int Record = Message + 22;
  localparam int OpenWindow = 3000;
  // Window of the first segment's ACK: the second segment fits, the third does not
  localparam int ShrunkWindow = 1500;
  localparam int TickCycles = 100;
  localparam int Offset = 8192;

  int sid;
  bit wide;

  function new(mz_tb_env env);
    string mode;
    super.new(env, "hs_window_shrink");
    watchdog_cycles = 400000;
    wide = $value$plusargs("MODE=%s", mode) && mode == "aes256";
    // Generated session 20 is AES-128 and 21 AES-256
    sid = wide ? 21 : 20;
  endfunction

  task body();
    mz_session_cfg cfg = new(sid);
    mz_start_gate gate = new();
    mz_peer_session peer;
    logic [15:0] tag;
    logic [31:0] start;
    logic [31:0] lost;
    mz_frame first;
    mz_frame_q copies;
    mz_frame_q last;
    mz_frame resend_ack;
    longint opened;
    longint shrunk;
    bit ok;

    set_timers(TickCycles, 20, 10, 1000, 8);
    cfg.mss = Mss;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(OpenWindow);
    cfg.ts_on = 1'b1;
    cfg.vlan_on = wide;
    open_tls(cfg, sid, 3);
    peer = env.peer.by_sid(sid);
    env.mac_tx.hold_policy = gate;

    // Send a three-segment record and lose its second segment
    progress($sformatf(
             "%s record of %0d bytes in segments of %0d, window %0d",
             wide ? "AES-256" : "AES-128",
             Record,
             Mss,
             OpenWindow
             ));
    start = env.model.snd_nxt_of(sid);
    lost  = start + 32'(Mss);
    peer.drop_list.push_back(peer.data_segments + 1);
    send_message(sid, Offset, Message, sid, tag);

    // Hold the second segment at the port until the first segment's ACK shrinks the window
    wait_offer(mz_now(), first);
    check(first != null, "the first segment is on the wire");
    if (first == null) return;
    gate.closed = 1'b1;
    peer.window_bytes = ShrunkWindow;
    for (int i = 0; i < 5000 && peer.whole_segments == 0; i++) env.wait_cycles(1);
    shrunk = mz_now();
    wait_rx_idle();
    check(session_frames(sid, 1'b1).size() == 1, "one segment left before the window shrank");
    progress($sformatf(
             "window now ends at 0x%08x, third segment ends at 0x%08x",
             start + 32'(Mss + ShrunkWindow),
             start + 32'(Record)
             ));
    opened = mz_now();
    gate.closed = 1'b0;

    // The timeout resends the lost segment, and its ACK opens room for the third
    send_done(tag, "HOST_SEND of the three-segment record", ok, 60000);
    if (!ok) return;
    for (int i = 0; i < 40000 && (peer.rcv_nxt != start + 32'(Record) || peer.held.size() > 0); i++)
      env.wait_cycles(1);
    wait_rx_idle();
    check(peer.induced.size() == 1 && peer.induced[0] == lost, $sformatf(
          "the peer lost the segment at 0x%08x", lost));
    env.keylog.induced(sid, lost);
    copies = frames_at(sid, lost);
    check(copies.size() == 2, $sformatf("the second segment sent twice, saw %0d", copies.size()));
    last = frames_at(sid, start + 32'(2 * Mss));
    resend_ack = peer_ack_of(sid, start + 32'(2 * Mss));
    check(last.size() == 1, "the third segment left once");
    if (last.size() == 1) begin
      mz_segment answer = peer_segment_before(sid, last[0].first_valid_cycle);
      logic [31:0] edge_seq = answer.ack + 32'(answer.window);
      check($signed(edge_seq - (start + 32'(Record))) >= 0, $sformatf(
            "third segment ends at 0x%08x, within the window edge 0x%08x announced %0d cycles before it",
            start + 32'(Record),
            edge_seq,
            last[0].first_valid_cycle - shrunk
            ));
      check(resend_ack != null && last[0].first_valid_cycle > resend_ack.last_beat_cycle,
            "the third segment waits for the ACK of the resend, which opens the window");
      check(mz_parse_frame(last[0].data).payload.size() == Record - 2 * Mss && (mz_parse_frame(
            last[0].data).flags & TcpFlagPsh) != 0, "the third segment ends the record with PSH");
      progress($sformatf(
               "gate opened at %0d, third segment at %0d, resend at %0d",
               opened,
               last[0].first_valid_cycle,
               (copies.size() == 2) ? copies[1].first_valid_cycle : -1
               ));
    end
    foreach (copies[i])
      check(mz_parse_frame(copies[i].data).payload.size() == Mss, "the middle segment is whole");
    check(env.scoreboard.resends == 1, $sformatf("one resend, saw %0d", env.scoreboard.resends));
    check_stream(sid, "after the resend");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
