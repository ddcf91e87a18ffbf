// Persist sends under a window held below one segment

class mz_test_persist_small_window extends mz_recovery_test;
  localparam int Sid = 31;
  localparam int TickCycles = 100;
  localparam int Persist = 20;
  localparam int RtoMax = 160;
  localparam int Mss = 1000;
  localparam int Window = 300;
  localparam int Message = 2600;
  localparam int Slack = 2 * TickCycles + 100;

  function new(mz_tb_env env);
    super.new(env, "persist_small_window");
    watchdog_cycles = 400000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] tag;
    mz_event done;
    mz_frame_q frames;
    int sizes[$];
    bit persisted[$];
    int interval = Persist;
    logic [31:0] start;
    set_timers(TickCycles, 100, 50, RtoMax, 8);
    write_reg(12'h044, Persist);
    cfg.mss = Mss;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'(Mss);
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);

    // The first segment fits the installed window; every ACK then holds it at 300 bytes
    progress($sformatf("message of %0d bytes, window %0d after the first segment", Message, Window
             ));
    peer.window_bytes = Window;
    env.model.piece_limit[Sid] = Window;
    start = env.model.snd_nxt_of(Sid);
    send_message(Sid, 0, Message, 5, tag);
    wait_done(tag, done, 200000);
    check(done != null && done.beats[0][47:40] == 8'h00, "the message completes");
    for (int i = 0; i < 5000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++) env.wait_cycles(1);
    check(peer.stream == pattern(Message, 5), "the peer holds the message");

    // Pieces: a whole first segment, then the window's share of each segment and its rest
    for (int left = Message - Mss; left > 0;) begin
      int segment = (left > Mss) ? Mss : left;
      left -= segment;
      while (segment > 0) begin
        persisted.push_back(segment > Window);
        sizes.push_back((segment > Window) ? Window : segment);
        segment -= sizes[$];
      end
    end
    frames = session_frames(Sid, 1'b1);
    check(frames.size() == sizes.size() + 1, $sformatf(
          "%0d data frames, expected %0d", frames.size(), sizes.size() + 1));

    // Nothing passes the window the peer last announced
    foreach (frames[i]) begin
      mz_segment segment = mz_parse_frame(frames[i].data);
      mz_segment answer = peer_segment_before(Sid, frames[i].first_valid_cycle);
      logic [31:0] edge_seq = (answer == null) ? start + 32'(Mss) : answer.ack + 32'(answer.window);
      check($signed(edge_seq - (segment.seq + 32'(segment.payload.size()))) >= 0, $sformatf(
            "frame at 0x%08x of %0d bytes passes the window edge 0x%08x",
            segment.seq,
            segment.payload.size(),
            edge_seq
            ));
    end

    // Persist sends wait the interval after the ACK that left nothing in flight
    for (int i = 0; i < sizes.size() && i + 1 < frames.size(); i++) begin
      mz_segment segment = mz_parse_frame(frames[i+1].data);
      mz_frame ack = peer_ack_of(Sid, segment.seq);
      longint gap;
      check(segment.payload.size() == sizes[i], $sformatf(
            "piece %0d has %0d bytes, expected %0d", i, segment.payload.size(), sizes[i]));
      if (ack == null) begin
        check(1'b0, $sformatf("the peer acknowledged up to 0x%08x", segment.seq));
        continue;
      end
      gap = frames[i+1].first_valid_cycle - ack.last_beat_cycle;
      if (persisted[i]) begin
        progress($sformatf(
                 "persist send %0d of %0d bytes %0d cycles after the ACK, interval %0d",
                 i,
                 sizes[i],
                 gap,
                 interval
                 ));
        check(gap >= interval * TickCycles - Slack && gap <= interval * TickCycles + Slack,
              $sformatf(
              "persist send %0d after %0d cycles, expected %0d", i, gap, interval * TickCycles));
        interval = (2 * interval > RtoMax) ? RtoMax : 2 * interval;
      end else begin
        progress($sformatf("piece %0d of %0d bytes fits, %0d cycles after the ACK", i, sizes[i], gap
                 ));
        check(gap <= Slack, $sformatf("piece %0d that fits waited %0d cycles", i, gap));
        interval = Persist;
      end
    end
    drain();
    check_capture();
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
