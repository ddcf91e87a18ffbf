// Helpers of the transport tests

typedef mz_frame mz_frame_q[$];

virtual class mz_tcp_test extends mz_top_test;
  function new(mz_tb_env env, string name);
    super.new(env, name);
  endfunction

  function mz_bytes_t pattern(int count, int seed);
    mz_bytes_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(8'(i * 7 + seed * 29 + i / 251));
    return bytes;
  endfunction

  // Name a plain session in the key log, so the capture checks can find it
  function void log_plain(mz_session_cfg cfg);
    string zeros = "";
    repeat (64) zeros = {zeros, "0"};
    env.keylog.session(cfg.sid, zeros, "TCP", cfg.local_ip, cfg.local_port, cfg.peer_ip,
                       cfg.peer_port, 0, cfg.snd_nxt, cfg.rcv_nxt);
  endfunction

  task send_message(int sid, int offset, int len, int seed, output logic [15:0] tag);
    write_buffer(offset, pattern(len, seed));
    host_send(sid, offset, len, 1'b0, tag);
  endtask

  task read_stat(logic [11:0] addr, output int value);
    logic [31:0] data;
    logic [ 1:0] resp;
    env.host.read_reg(addr, data, resp);
    check(resp == 2'b00, $sformatf("register 0x%03x answered OKAY", addr));
    value = int'(data);
  endtask

  // Set the timer registers in timer ticks of a given number of cycles
  task set_timers(int tick_cycles, int rto_init, int rto_min, int rto_max, int retries);
    write_reg(12'h020, 32'(tick_cycles));
    write_reg(12'h024, 32'(rto_init));
    write_reg(12'h028, 32'(rto_min));
    write_reg(12'h02c, 32'(rto_max));
    write_reg(12'h030, 32'(retries));
  endtask

  function bit of_session(mz_segment segment, int sid);
    mz_model_session session = env.model.sessions[sid];
    return segment.valid && segment.src_port == session.src_port &&
        segment.src_ip == session.src_ip && segment.dst_port == session.dst_port;
  endfunction

  // Whole frames of a session on the wire after a cycle: 1 with payload, 0 without
  function mz_frame_q session_frames(int sid, bit with_payload, longint after = -1);
    mz_frame_q found;
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.aborted || frame.first_valid_cycle <= after) continue;
      segment = mz_parse_frame(frame.data);
      if (!of_session(segment, sid)) continue;
      if ((segment.payload.size() > 0) == with_payload) found.push_back(frame);
    end
    return found;
  endfunction

  // Data frames of a session that carry a sequence number
  function mz_frame_q frames_at(int sid, logic [31:0] seq, longint after = -1);
    mz_frame_q found;
    mz_frame_q frames = session_frames(sid, 1'b1, after);
    foreach (frames[i]) if (mz_parse_frame(frames[i].data).seq == seq) found.push_back(frames[i]);
    return found;
  endfunction

  function int aborted_frames(int sid);
    int count = 0;
    foreach (env.mac_tx.history[i]) begin
      mz_frame frame = env.mac_tx.history[i];
      if (frame.aborted && of_session(mz_parse_frame(frame.data), sid)) count++;
    end
    return count;
  endfunction

  // Cycle of the last beat of a frame the peer sent, by its number
  function longint rx_end_cycle(int index);
    foreach (env.mac_rx.history[i])
    if (env.mac_rx.history[i].index == index) return env.mac_rx.history[i].last_beat_cycle;
    return -1;
  endfunction

  function mz_event handback_event(int sid);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_HANDBACK && int'(item.beats[0][21:16]) == sid) return item;
    end
    return null;
  endfunction

  function mz_event done_of(logic [15:0] tag);
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_DONE && item.beats[0][31:16] == tag) return item;
    end
    return null;
  endfunction

  task wait_handback(int sid, int limit, output mz_event item);
    item = handback_event(sid);
    for (int cycle = 0; cycle < limit && item == null; cycle++) begin
      env.wait_cycles(1);
      item = handback_event(sid);
    end
    check(item != null, $sformatf("HANDBACK of session %0d within %0d cycles", sid, limit));
  endtask

  // Wait until the peer has taken a number of whole segments of a session
  task wait_segments(int sid, int count, int limit = 20000);
    mz_peer_session peer = env.peer.by_sid(sid);
    for (int cycle = 0; cycle < limit && peer.whole_segments < count; cycle++) env.wait_cycles(1);
    check(peer.whole_segments >= count, $sformatf(
          "session %0d: peer took %0d of %0d segments", sid, peer.whole_segments, count));
  endtask

  task wait_rx_idle();
    while (env.mac_rx.backlog() > 0) env.wait_cycles(1);
    env.wait_cycles(300);
  endtask

  // Frame of the peer to the engine at a chosen sequence number and flags
  task peer_segment(int sid, logic [7:0] flags, logic [31:0] seq, mz_bytes_t payload);
    mz_peer_session peer = env.peer.by_sid(sid);
    env.peer.put_frame(env.peer.make_frame(peer, flags, payload, seq));
  endtask

  // Resend of a lost segment after the third duplicate ACK: cycles, or -1
  function longint resend_delay(int sid, int dup_before, logic [31:0] lost_seq);
    mz_peer_session peer = env.peer.by_sid(sid);
    mz_frame_q resent;
    longint third_ack;
    if (peer.dup_ack_frames.size() < dup_before + 3) return -1;
    third_ack = rx_end_cycle(peer.dup_ack_frames[dup_before+2]);
    resent = frames_at(sid, lost_seq, third_ack);
    if (third_ack < 0 || resent.size() == 0) return -1;
    return resent[0].first_valid_cycle - third_ack;
  endfunction
  // Send a message whose segment drop_index the peer loses, and time the fast retransmit
  // Small messages that follow give the duplicate ACKs where the ring holds no more segments
  task lose_one(int sid, int offset, int len, int drop_index, int seed, output longint delay,
                input int followers = 0);
    mz_peer_session peer = env.peer.by_sid(sid);
    int dup_before = peer.dup_ack_frames.size();
    int induced_before = peer.induced.size();
    logic [15:0] tag;
    logic [31:0] lost_seq;
    delay = -1;
    peer.drop_list.push_back(peer.data_segments + drop_index);
    send_message(sid, offset, len, seed, tag);
    expect_ok(tag, $sformatf("HOST_SEND of %0d bytes on session %0d", len, sid));
    for (int i = 0; i < followers; i++) begin
      send_message(sid, offset + len + 16 - len % 16 + 112 * i, 100, seed + i, tag);
      expect_ok(tag, $sformatf("HOST_SEND of 100 bytes behind the loss on session %0d", sid));
    end
    for (int i = 0; i < 10000 && peer.rcv_nxt != env.model.snd_nxt_of(sid); i++) env.wait_cycles(1);
    check(peer.induced.size() == induced_before + 1, $sformatf("session %0d: one segment lost", sid
          ));
    if (peer.induced.size() != induced_before + 1) return;
    lost_seq = peer.induced[$];
    env.keylog.induced(sid, lost_seq);
    delay = resend_delay(sid, dup_before, lost_seq);
    check(delay >= 0, $sformatf(
          "session %0d: resend of 0x%08x after the third duplicate ACK", sid, lost_seq));
    check(peer.held.size() == 0 && peer.rcv_nxt == env.model.snd_nxt_of(sid), $sformatf(
          "session %0d: the peer holds every byte", sid));
    progress($sformatf(
             "session %0d: seq 0x%08x resent %0d cycles after the third duplicate ACK",
             sid,
             lost_seq,
             delay
             ));
  endtask
endclass
