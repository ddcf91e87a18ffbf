// Helpers of the recovery tests

virtual class mz_recovery_test extends mz_race_test;
  function new(mz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Peer ACK that covers only part of what the peer holds
  task partial_ack(int sid, logic [31:0] ack);
    mz_peer_session peer = env.peer.by_sid(sid);
    logic [31:0] held = peer.rcv_nxt;
    peer.rcv_nxt = ack;
    env.peer.send_ack(peer);
    peer.rcv_nxt = held;
  endtask

  // Latest frame of the peer on a session whose last beat came before a cycle, or null
  function mz_segment peer_segment_before(int sid, longint cycle);
    mz_model_session session = env.model.sessions[sid];
    mz_segment found = null;
    foreach (env.mac_rx.history[i]) begin
      mz_frame   frame = env.mac_rx.history[i];
      mz_segment segment;
      if (frame.error || frame.dropped || frame.last_beat_cycle >= cycle) continue;
      segment = mz_parse_frame(frame.data);
      if (segment.valid && segment.src_port == session.dst_port &&
          segment.dst_port == session.src_port && segment.src_ip == session.dst_ip)
        found = segment;
    end
    return found;
  endfunction

  // First frame of the peer on a session that acknowledges a sequence number
  function mz_frame peer_ack_of(int sid, logic [31:0] ack, longint after = -1);
    mz_model_session session = env.model.sessions[sid];
    foreach (env.mac_rx.history[i]) begin
      mz_frame   frame = env.mac_rx.history[i];
      mz_segment segment;
      if (frame.error || frame.dropped || frame.last_beat_cycle <= after) continue;
      segment = mz_parse_frame(frame.data);
      if (segment.valid && segment.src_port == session.dst_port &&
          segment.dst_port == session.src_port && segment.ack == ack)
        return frame;
    end
    return null;
  endfunction

  // Cycles a frame of a number of bytes takes on the paced 25 Gb/s line
  function int wire_cycles(int bytes);
    return ((bytes + 20) * 23 + 124) / 125;
  endfunction

  // Payload of a frame
  function mz_bytes_t payload_of(mz_frame frame);
    return mz_parse_frame(frame.data).payload;
  endfunction

  function int event_index(mz_event item);
    foreach (env.host.event_log[i]) if (env.host.event_log[i] == item) return i;
    return -1;
  endfunction
endclass
