// Helpers of the race and sweep tests

// Holds a range of beats of every frame for a number of cycles each
class mz_beat_hold extends mz_tx_hold;
  int first_beat;
  int last_beat;
  int cycles;
  int asked_beat;
  int count;

  function new(int first_beat, int last_beat, int cycles);
    this.first_beat = first_beat;
    this.last_beat = last_beat;
    this.cycles = cycles;
    asked_beat = -1;
    count = 0;
  endfunction

  function bit hold(int beat);
    if (beat != asked_beat) begin
      asked_beat = beat;
      count = 0;
    end
    if (beat >= first_beat && beat <= last_beat && count < cycles) begin
      count++;
      return 1'b1;
    end
    return 1'b0;
  endfunction
endclass

virtual class mz_race_test extends mz_tcp_test;
  // TLS form of a test, chosen by +MODE=tls
  bit tls_mode;

  function new(mz_tb_env env, string name);
    string mode;
    super.new(env, name);
    tls_mode = $value$plusargs("MODE=%s", mode) && mode == "tls";
  endfunction

  // Plain or TLS session of the test's form
  function void session_mode(mz_session_cfg cfg, int index);
    if (tls_mode) begin
      cfg.rec_seq = 0;
      tls_session(cfg, index);
    end else log_plain(cfg);
  endfunction

  // TCP payload of a template body in the test's form
  function int wire_len(int body);
    return tls_mode ? body + 22 : body;
  endfunction

  // Tick, and an ACK that sets the peer window a number of cycles after the tick starts;
  // a negative delay starts the ACK first
  task tick_with_window(mz_tick hit, int sid, int window, int delay, output longint offset);
    int index = env.mac_rx.queued;
    offset = 0;
    fork
      begin
        if (delay < 0) env.wait_cycles(-delay);
        send_tick(hit);
      end
      begin
        if (delay > 0) env.wait_cycles(delay);
        index = env.mac_rx.queued;
        env.peer.set_window(sid, window);
      end
    join
    while (rx_end_cycle(index) < 0) env.wait_cycles(1);
    offset = rx_end_cycle(index) - hit.last_beat_cycle;
  endtask

  // The FIRED or REFUSED event of a trigger after a cycle
  task wait_outcome(int trg, longint after, output mz_event outcome, input int limit = 5000);
    outcome = null;
    for (int cycle = 0; cycle < limit && outcome == null; cycle++) begin
      foreach (env.host.event_log[i]) begin
        mz_event item = env.host.event_log[i];
        if (outcome == null && item.cycle >= after &&
            (item.etype == mz_pkg::EVT_FIRED || item.etype == mz_pkg::EVT_REFUSED) &&
            int'(item.beats[0][35:24]) == trg)
          outcome = item;
      end
      if (outcome == null) env.wait_cycles(1);
    end
    check(outcome != null, $sformatf("trigger %0d reported within %0d cycles", trg, limit));
  endtask

  // Give the model a tick the engine has answered, with the peer window it saw; an aborted
  // frame cut before its addresses is matched first, or a later frame would take its place
  function void replay_tick(mz_tick hit, int sid, logic [15:0] peer_wnd);
    logic [15:0] current = env.model.sessions[sid].peer_wnd;
    env.model.sessions[sid].peer_wnd = peer_wnd;
    env.model.tick(hit);
    env.model.sessions[sid].peer_wnd = current;
    settle_refused_frame(sid, hit.last_beat_cycle);
    settle_short_aborts(sid);
    env.scoreboard.flush();
  endfunction

  // Frames of a session on the wire from a cycle on, aborted ones included
  function mz_frame_q frames_since(int sid, longint after);
    mz_frame_q found;
    mz_model_session session = env.model.sessions[sid];
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.first_valid_cycle < after) continue;
      segment = mz_parse_frame(frame.data);
      // A frame cut before its addresses carries the peer's MAC first
      if (frame.aborted && !segment.tuple_valid) begin
        if (frame.size() >= 6 && mz_get_be(frame.data, 0, 6) == session.dst_mac)
          found.push_back(frame);
      end else if (segment.tuple_valid && segment.src_port == session.src_port &&
                   segment.src_ip == session.src_ip && segment.dst_port == session.dst_port)
        found.push_back(frame);
    end
    return found;
  endfunction

  // The model expects an aborted frame for every refused spec=header fire. A fire refused
  // before its frame could start sends none, so drop that expectation when none was seen.
  function void settle_refused_frame(int sid, longint after);
    mz_frame_q seen = frames_since(sid, after);
    int aborted = 0;
    foreach (seen[i]) if (seen[i].aborted) aborted++;
    if (aborted > 0) return;
    foreach (env.model.frames[i]) begin
      if (env.model.frames[i].sid == sid && env.model.frames[i].abort) begin
        progress($sformatf("session %0d: refused before its frame started", sid));
        env.model.frames.delete(i);
        return;
      end
    end
  endfunction

  // Match aborted frames cut before their addresses, which the scoreboard cannot place
  function void settle_short_aborts(int sid);
    int index = 0;
    while (index < env.scoreboard.pending_frames.size()) begin
      mz_frame frame = env.scoreboard.pending_frames[index];
      mz_segment segment = mz_parse_frame(frame.data);
      bit taken = 1'b0;
      if (frame.aborted && !segment.tuple_valid && frame.size() >= 6 && mz_get_be(
              frame.data, 0, 6
          ) == env.model.sessions[sid].dst_mac) begin
        foreach (env.model.frames[i]) begin
          if (!taken && env.model.frames[i].sid == sid && env.model.frames[i].abort) begin
            mz_expect_frame expected = env.model.frames[i];
            bit same = 1'b1;
            // Bytes before the IPv4 identification depend on nothing the test varies
            for (int b = 0; b < frame.size() && b < expected.ip_offset + 4; b++)
            if (frame.data[b] != expected.data[b]) same = 1'b0;
            check(same, $sformatf(
                  "short aborted frame %0d of session %0d starts as expected", frame.index, sid));
            check(frame.size() <= expected.abort_by_bytes, $sformatf(
                  "short aborted frame %0d ends by byte %0d", frame.index, expected.abort_by_bytes
                  ));
            env.model.frames.delete(i);
            env.scoreboard.frames_aborted_ok++;
            taken = 1'b1;
          end
        end
      end
      if (taken) env.scoreboard.pending_frames.delete(index);
      else index++;
    end
  endfunction

  // A session's payload reached the peer in order and whole
  function void check_stream(int sid, string what);
    mz_peer_session peer = env.peer.by_sid(sid);
    check(peer.held.size() == 0 && peer.rcv_nxt == env.model.snd_nxt_of(sid), $sformatf(
          "%s: peer holds every byte up to 0x%08x, at 0x%08x with %0d pieces held",
          what,
          env.model.snd_nxt_of(
              sid
          ),
          peer.rcv_nxt,
          peer.held.size()
          ));
  endfunction

  // HOST_SEND word without telling the model
  function logic [127:0] send_word(int sid, int offset, int len, output logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(sid);
    word.hbuf_offset = 16'(offset);
    word.len = 16'(len);
    return word;
  endfunction

  // Wait until the session has no byte unacknowledged in the model
  task wait_acked(int sid, int limit = 20000);
    for (int i = 0; i < limit && env.model.sessions[sid].snd_una != env.model.snd_nxt_of(sid); i++)
      env.wait_cycles(1);
    check(env.model.sessions[sid].snd_una == env.model.snd_nxt_of(sid), $sformatf(
          "session %0d: every byte acknowledged", sid));
  endtask
endclass
