// Handback of a session with sends waiting in its queue

class mz_test_handback_queue extends mz_tcp_test;
  localparam int Sid = 37;
  localparam int Queued = 3;
  localparam int MessageBytes = 600;

  function new(mz_tb_env env);
    super.new(env, "handback_queue");
    watchdog_cycles = 200000;
  endfunction

  // Queue a send behind the shut window; the model learns only its HANDED_BACK completion
  task queue_send(int index, output logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    int offset = index * 1024;
    write_buffer(offset, pattern(MessageBytes, index + 1));
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(Sid);
    word.hbuf_offset = 16'(offset);
    word.len = 16'(MessageBytes);
    env.model.expect_done(word, 8'h0d, '0, '0, $sformatf("queued HOST_SEND %0d", index));
    env.scoreboard.flush();
    env.host.command({word});
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    logic [15:0] tags[Queued];
    logic [15:0] handback_tag;
    mz_event handed;
    int data_frames;

    // Open a session whose peer window is shut
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd0;
    log_plain(cfg);
    open_session(cfg);

    // Queue sends that the window holds back
    for (int i = 0; i < Queued; i++) queue_send(i, tags[i]);
    env.wait_cycles(2000);
    foreach (tags[i]) check(done_of(tags[i]) == null, $sformatf("send %0d still queued", i));
    progress($sformatf("%0d sends queued behind a zero window", Queued));

    // Hand the session back
    handback(Sid, handback_tag);
    expect_ok(handback_tag, "SESS_HANDBACK");
    wait_handback(Sid, 20000, handed);
    env.wait_cycles(2000);

    // Expect one HANDED_BACK completion for each queued send, and no other
    foreach (tags[i]) begin
      int count = 0;
      mz_event done = done_of(tags[i]);
      foreach (env.host.event_log[e]) begin
        mz_event item = env.host.event_log[e];
        if (item.etype == mz_pkg::EVT_DONE && item.beats[0][31:16] == tags[i]) count++;
      end
      check(count == 1, $sformatf("send %0d completed %0d times, expected once", i, count));
      if (done != null) begin
        mz_pkg::evt_done_t fields = done.beats[0];
        check(fields.status == mz_pkg::ST_HANDED_BACK, $sformatf(
              "send %0d completed with %s, expected HANDED_BACK", i, fields.status.name()));
      end
    end
    check(count_events(mz_pkg::EVT_DONE) == Queued + 2, $sformatf(
          "%0d completions, expected %0d (install, %0d sends, handback)",
          count_events(
              mz_pkg::EVT_DONE
          ),
          Queued + 2,
          Queued
          ));
    data_frames = session_frames(Sid, 1'b1).size();
    check(data_frames == 0, $sformatf("no data left on the session, saw %0d frames", data_frames));
    progress($sformatf("%0d completions after the handback", count_events(mz_pkg::EVT_DONE)));
  endtask
endclass
