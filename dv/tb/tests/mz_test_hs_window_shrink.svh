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

  // Largest right edge the peer announced for a session before a cycle
  function logic [31:0] largest_edge(logic [31:0] base, logic [31:0] first_edge, longint cycle);
    mz_model_session session = env.model.sessions[sid];
    logic [31:0] largest = first_edge;
    foreach (env.mac_rx.history[i]) begin
      mz_frame frame = env.mac_rx.history[i];
      mz_segment segment;
      logic [31:0] right;
      if (frame.error || frame.dropped || frame.last_beat_cycle >= cycle) continue;
      segment = mz_parse_frame(frame.data);
      if (!segment.valid || segment.src_port != session.dst_port ||
          segment.dst_port != session.src_port || (segment.flags & TcpFlagAck) == 0)
        continue;
      right = segment.ack + (32'(segment.window) << session.peer_wscale);
      if ($signed(right - base) > $signed(largest - base)) largest = right;
    end
    return largest;
  endfunction

  task check_edges(logic [31:0] base, logic [31:0] first_edge);
    mz_frame_q frames = session_frames(sid, 1'b1);
    int late = 0;
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      logic [31:0] right = segment.seq + 32'(segment.payload.size());
      logic [31:0] largest = largest_edge(base, first_edge, frames[i].first_valid_cycle);
      if ($signed(largest - right) < 0) begin
        late++;
        check(1'b0, $sformatf(
              "segment 0x%08x ends at 0x%08x, past the largest edge 0x%08x announced before it",
              segment.seq,
              right,
              largest
              ));
      end
    end
    progress($sformatf(
             "%0d data segments checked against the largest announced edge, %0d past it",
             frames.size(),
             late
             ));
  endtask

  // Check that only dropped segments were sent again, each time byte for byte
  task check_resends();
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_frame_q frames = session_frames(sid, 1'b1);
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      mz_frame_q copies = frames_at(sid, segment.seq);
      bit dropped = 1'b0;
      if (copies[0] == frames[i]) continue;
      foreach (peer.induced[j]) if (peer.induced[j] == segment.seq) dropped = 1'b1;
      check(dropped, $sformatf(
            "segment 0x%08x sent again only after the peer dropped it", segment.seq));
      check(payload_of(frames[i]) == payload_of(copies[0]), $sformatf(
            "segment 0x%08x sent again byte for byte", segment.seq));
    end
  endtask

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

    // Wait for the record to complete after the resend of the lost segment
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
    if (copies.size() == 2)
      check(payload_of(copies[1]) == payload_of(copies[0]) && payload_of(copies[0]).size() == Mss,
            "the resend carries the lost segment whole and byte for byte");

    // Accept a third segment that was issued before the shrink and leaves beyond the new edge
    last = frames_at(sid, start + 32'(2 * Mss));
    resend_ack = peer_ack_of(sid, start + 32'(2 * Mss));
    check(last.size() == 1, "the third segment left once");
    if (last.size() == 1) begin
      check(payload_of(last[0]).size() == Record - 2 * Mss && (mz_parse_frame(last[0].data
            ).flags & TcpFlagPsh) != 0, "the third segment ends the record with PSH");
      progress($sformatf(
               "gate opened at %0d, third segment at %0d %s the ACK of the resend, resend at %0d",
               opened,
               last[0].first_valid_cycle,
               (resend_ack != null && last[0].first_valid_cycle > resend_ack.last_beat_cycle) ?
                   "after" : "before",
               (copies.size() == 2) ? copies[1].first_valid_cycle : -1
               ));
    end

    // Check every segment against the largest edge announced before it started
    check_edges(start, start + 32'(OpenWindow));
    check_resends();
    check(env.scoreboard.resends == 1, $sformatf("one resend, saw %0d", env.scoreboard.resends));
    check_stream(sid, "after the resend");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
