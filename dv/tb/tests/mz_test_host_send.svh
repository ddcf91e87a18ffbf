// Plain host sends, raw frames and the send queue limit

class mz_test_host_send extends mz_tcp_test;
  localparam int Sid = 41;

  function new(mz_tb_env env);
    super.new(env, "host_send");
    watchdog_cycles = 300000;
  endfunction

  // One message: segments of mss bytes, PSH on the last, DONE after the last commits
  task message(int len, int seed);
    logic [31:0] first = env.model.snd_nxt_of(Sid);
    logic [15:0] tag;
    mz_event done;
    mz_frame_q frames;
    int segments = (len + 1459) / 1460;
    send_message(Sid, 0, len, seed, tag);
    wait_done(tag, done, 20000);
    check(done != null && done.beats[0][47:40] == 8'h00, $sformatf("HOST_SEND of %0d bytes OK", len
          ));
    if (done == null) return;
    check(done.beats[0][127:64] == 64'(len), $sformatf(
          "DONE detail %0d bytes, expected %0d", done.beats[0][127:64], len));
    frames = session_frames(Sid, 1'b1);
    for (int i = 0; i < segments; i++) begin
      logic [31:0] seq = first + 32'(1460 * i);
      mz_frame_q found = frames_at(Sid, seq);
      mz_segment segment;
      if (found.size() == 0) begin
        check(1'b0, $sformatf("segment %0d of the %0d-byte message on the wire", i, len));
        continue;
      end
      segment = mz_parse_frame(found[0].data);
      check(segment.payload.size() == ((i == segments - 1) ? len - 1460 * i : 1460), $sformatf(
            "segment %0d of the %0d-byte message carries %0d bytes", i, len, segment.payload.size()
            ));
      check(((segment.flags & TcpFlagPsh) != 0) == (i == segments - 1), $sformatf(
            "PSH only on the last segment (segment %0d of %0d)", i, segments));
      if (i == segments - 1)
        check(found[0].last_beat_cycle < done.cycle, $sformatf(
              "DONE at cycle %0d after the last beat at %0d", done.cycle, found[0].last_beat_cycle
              ));
    end
    progress($sformatf("%0d bytes in %0d segments", len, segments));
  endtask

  task raw(int len, logic [7:0] status);
    mz_bytes_t frame = pattern(len, len);
    logic [15:0] tag;
    logic [7:0] seen;
    logic [63:0] detail;
    frame[12] = 8'h88;
    frame[13] = 8'hb5;
    write_buffer(20480, frame);
    host_send(0, 20480, len, 1'b1, tag);
    done_status(tag, seen, detail);
    check(seen == status, $sformatf(
          "RAW_SEND of %0d bytes completed 0x%02x, expected 0x%02x", len, seen, status));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    logic [15:0] tags[5];
    int done_before;
    cfg.mss = 1460;
    open_session(cfg);

    progress("messages of 1, 1460 and 10000 bytes");
    message(1, 1);
    message(1460, 2);
    message(10000, 3);

    progress("raw frames");
    raw(60, 8'h00);
    raw(1518, 8'h00);
    raw(1519, 8'h02);
    raw(13, 8'h02);
    drain();

    // Four messages wait behind a closed window, and a fifth finds the queue full
    progress("send queue full");
    env.peer.set_window(Sid, 0);
    wait_rx_idle();
    done_before = count_events(mz_pkg::EVT_DONE);
    for (int i = 0; i < 5; i++) send_message(Sid, 24576 + 256 * i, 100 + i, 10 + i, tags[i]);
    begin
      logic [ 7:0] status;
      logic [63:0] detail;
      done_status(tags[4], status, detail);
      check(status == 8'h07, $sformatf("fifth HOST_SEND completed 0x%02x, expected BUSY", status));
    end
    env.wait_cycles(2000);
    check(count_events(mz_pkg::EVT_DONE) == done_before + 1,
          "no queued message completed while the window is shut");
    env.peer.set_window(Sid, 65536);
    for (int i = 0; i < 4; i++) expect_ok(tags[i], $sformatf("queued HOST_SEND %0d", i));
    drain();
    check_capture();
  endtask
endclass
