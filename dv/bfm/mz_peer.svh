// Exchange peer model

class mz_peer_session;
  int               sid;
  bit               tls;
  bit               vlan_on;
  logic      [15:0] vlan_tci;
  logic      [47:0] engine_mac;
  logic      [47:0] peer_mac;
  logic      [31:0] engine_ip;
  logic      [31:0] peer_ip;
  logic      [15:0] engine_port;
  logic      [15:0] peer_port;
  bit               ts_on;

  // Sequence space seen from the peer
  logic      [31:0] rcv_nxt;
  logic      [31:0] snd_nxt;
  logic      [31:0] last_ack_sent;
  logic      [31:0] ts_recent;
  logic      [31:0] ts_clock;
  logic      [15:0] ip_id;
  // Window in bytes and the scale the engine applies to it
  int               window_bytes;
  int               wscale;

  // Acknowledgement policy
  bit               ack_delayed;
  int               ack_every;
  int               unacked_segments;
  bit               ack_suspended;

  // Segment numbers to drop once, counted from 0 over data segments
  int               drop_list        [$];
  int               data_segments;

  // Received stream, and segments held beyond a hole
  mz_bytes_t        stream;
  mz_bytes_t        held[logic            [31:0]];
  // RX frame numbers of the duplicate ACKs sent
  int               dup_ack_frames   [$];
  int               whole_segments;
  int               retransmissions;
  int               out_of_order;
  // Sequence numbers of segments the peer dropped on purpose
  logic      [31:0] induced          [$];
  // Frames that arrived after the session was closed
  int               after_close;
  bit               closed;

  function new(int sid);
    this.sid = sid;
    tls = 1'b0;
    vlan_on = 1'b0;
    vlan_tci = 0;
    ts_on = 1'b0;
    ts_recent = 0;
    ts_clock = 32'h1000;
    ip_id = 16'h100;
    window_bytes = 65535;
    wscale = 0;
    ack_delayed = 1'b0;
    ack_every = 2;
    unacked_segments = 0;
    ack_suspended = 1'b0;
    data_segments = 0;
    whole_segments = 0;
    retransmissions = 0;
    out_of_order = 0;
    after_close = 0;
    closed = 1'b0;
  endfunction

  function logic [15:0] window_field();
    int value = window_bytes >> wscale;
    return (value > 65535) ? 16'hffff : 16'(value);
  endfunction
endclass

class mz_peer;
  mz_mac_rx_source rx;
  mz_peer_session sessions[$];
  // Hold back one frame and send it after the next one
  bit reorder_next;
  mz_bytes_t held_frame;
  bit held;
  int frames_seen;
  int frames_unknown;
  int bad_checksums;
  bit verbose;

  function new(mz_mac_rx_source rx);
    this.rx = rx;
    reorder_next = 1'b0;
    held = 1'b0;
    frames_seen = 0;
    frames_unknown = 0;
    bad_checksums = 0;
    verbose = 1'b0;
  endfunction

  function mz_peer_session find(mz_segment segment);
    foreach (sessions[i]) begin
      mz_peer_session item = sessions[i];
      if (item.engine_ip == segment.src_ip && item.peer_ip == segment.dst_ip &&
          item.engine_port == segment.src_port && item.peer_port == segment.dst_port)
        return item;
    end
    return null;
  endfunction

  function mz_peer_session by_sid(int sid);
    foreach (sessions[i]) if (sessions[i].sid == sid) return sessions[i];
    return null;
  endfunction

  // Frame from the peer to the engine
  function mz_bytes_t make_frame(mz_peer_session session, logic [7:0] flags, mz_bytes_t payload,
                                 logic [31:0] seq);
    mz_bytes_t frame;
    session.ts_clock += 1;
    frame = mz_build_frame(
        session.engine_mac,
        session.peer_mac,
        session.vlan_on,
        session.vlan_tci,
        8'h00,
        session.ip_id,
        8'd64,
        session.peer_ip,
        session.engine_ip,
        session.peer_port,
        session.engine_port,
        seq,
        session.rcv_nxt,
        flags,
        session.window_field(),
        session.ts_on,
        session.ts_clock,
        session.ts_recent,
        payload
    );
    session.ip_id++;
    return frame;
  endfunction

  task put_frame(mz_bytes_t frame);
    if (reorder_next && !held) begin
      held_frame = frame;
      held = 1'b1;
      reorder_next = 1'b0;
      return;
    end
    rx.send(frame);
    if (held) begin
      rx.send(held_frame);
      held = 1'b0;
    end
  endtask

  task send_ack(mz_peer_session session);
    mz_bytes_t empty;
    session.last_ack_sent = session.rcv_nxt;
    session.unacked_segments = 0;
    put_frame(make_frame(session, TcpFlagAck, empty, session.snd_nxt));
  endtask

  task send_dup_ack(mz_peer_session session);
    session.dup_ack_frames.push_back(rx.queued);
    send_ack(session);
  endtask

  // Data from the exchange to the engine
  task send_data(int sid, mz_bytes_t payload);
    mz_peer_session session = by_sid(sid);
    mz_bytes_t frame;
    frame = make_frame(session, TcpFlagAck | TcpFlagPsh, payload, session.snd_nxt);
    session.snd_nxt += payload.size();
    put_frame(frame);
  endtask

  // Data at a chosen sequence number, for resends of the peer's own data
  task send_data_at(int sid, logic [31:0] seq, mz_bytes_t payload);
    mz_peer_session session = by_sid(sid);
    put_frame(make_frame(session, TcpFlagAck | TcpFlagPsh, payload, seq));
  endtask

  task send_rst(int sid);
    mz_peer_session session = by_sid(sid);
    mz_bytes_t empty;
    put_frame(make_frame(session, TcpFlagRst | TcpFlagAck, empty, session.snd_nxt));
    session.closed = 1'b1;
  endtask

  task send_fin(int sid);
    mz_peer_session session = by_sid(sid);
    mz_bytes_t empty;
    put_frame(make_frame(session, TcpFlagFin | TcpFlagAck, empty, session.snd_nxt));
    session.snd_nxt += 1;
  endtask

  function void delay_acks(int sid, bit delayed);
    mz_peer_session session = by_sid(sid);
    session.ack_delayed = delayed;
  endfunction

  function void suspend_acks(int sid, bit suspended);
    mz_peer_session session = by_sid(sid);
    session.ack_suspended = suspended;
  endfunction

  // Set the advertised window and announce it
  task set_window(int sid, int bytes, bit announce = 1'b1);
    mz_peer_session session = by_sid(sid);
    session.window_bytes = bytes;
    if (announce) send_ack(session);
  endtask

  task receive(mz_frame frame);
    mz_segment segment;
    mz_peer_session session;
    frames_seen++;
    if (frame.aborted) return;
    segment = mz_parse_frame(frame.data);
    if (!segment.valid) begin
      frames_unknown++;
      return;
    end
    session = find(segment);
    if (session == null) begin
      frames_unknown++;
      return;
    end
    if (!segment.ip_sum_ok || !segment.tcp_sum_ok) begin
      bad_checksums++;
      $error("peer: bad checksum on session %0d: %s", session.sid, segment.describe());
      return;
    end
    if (session.closed) session.after_close++;
    if (segment.ts_present) session.ts_recent = segment.ts_val;
    if (verbose)
      $display("[%0d] peer: session %0d got %s", mz_now(), session.sid, segment.describe());
    if (segment.payload.size() == 0) return;

    // Drop on request
    if (session.drop_list.size() > 0 && session.drop_list[0] == session.data_segments) begin
      void'(session.drop_list.pop_front());
      session.induced.push_back(segment.seq);
      session.data_segments++;
      if (verbose)
        $display("[%0d] peer: session %0d dropped seq=0x%08x", mz_now(), session.sid, segment.seq);
      return;
    end
    session.data_segments++;

    // Take in-order data, answer a gap at once
    if (segment.seq == session.rcv_nxt) begin
      foreach (segment.payload[i]) session.stream.push_back(segment.payload[i]);
      session.rcv_nxt += segment.payload.size();
      session.whole_segments++;
      // Fill the hole from held segments
      while (session.held.exists(
          session.rcv_nxt
      )) begin
        mz_bytes_t piece = session.held[session.rcv_nxt];
        session.held.delete(session.rcv_nxt);
        foreach (piece[i]) session.stream.push_back(piece[i]);
        session.rcv_nxt += piece.size();
        session.whole_segments++;
      end
      session.unacked_segments++;
      if (!session.ack_suspended &&
          (!session.ack_delayed || session.unacked_segments >= session.ack_every))
        send_ack(session);
    end else if ($signed(segment.seq - session.rcv_nxt) < 0) begin
      session.retransmissions++;
      if (!session.ack_suspended) send_ack(session);
    end else begin
      session.out_of_order++;
      session.held[segment.seq] = segment.payload;
      if (!session.ack_suspended) send_dup_ack(session);
    end
  endtask

  // Flush delayed acknowledgements
  task flush_acks();
    foreach (sessions[i]) begin
      if (sessions[i].unacked_segments > 0 && !sessions[i].ack_suspended) send_ack(sessions[i]);
    end
  endtask
endclass
