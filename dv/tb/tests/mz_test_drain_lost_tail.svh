// FIN drain with the last segment of the record lost

class mz_test_drain_lost_tail extends mz_tls_send_test;
  localparam int Sid = 20;
  localparam int MessageLen = 4000;
  localparam int RecordLen = MessageLen + 22;
  localparam int Offset = 4096;

  function new(mz_tb_env env);
    super.new(env, "drain_lost_tail");
    watchdog_cycles = 600000;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [15:0] tag;
    logic [31:0] start;
    logic [31:0] lost_seq;
    longint unsigned record;
    mz_event handed;
    mz_event done;
    mz_frame_q resent;
    bit ok;

    // Timer tick of 100 cycles, so that the timeout resends within a few thousand cycles
    set_timers(100, 50, 20, 100000, 8);
    cfg.mss = 1448;
    open_tls(cfg, Sid, 9);
    peer   = env.peer.by_sid(Sid);
    start  = env.model.snd_nxt_of(Sid);
    record = env.model.sessions[Sid].rec_seq;

    progress("FIN after the first of three segments, the third lost by the peer");
    peer.drop_list.push_back(peer.data_segments + 2);
    send_message(Sid, Offset, MessageLen, 5, tag);
    wait_segments(Sid, 1, 3000);
    env.peer.send_fin(Sid);
    expect_drain_ack(Sid);
    send_done(tag, "HOST_SEND cut by the FIN", ok);
    check(peer.induced.size() == 1, "the peer dropped the last segment");
    if (peer.induced.size() == 0) return;
    lost_seq = peer.induced[0];
    env.keylog.induced(Sid, lost_seq);
    check(lost_seq == start + 32'd2896, $sformatf(
          "the lost segment starts at 0x%08x, expected 0x%08x", lost_seq, start + 32'd2896));

    // The record is resent before the session is handed back
    wait_handback(Sid, 40000, handed);
    resent = frames_at(Sid, lost_seq);
    check(resent.size() == 2, $sformatf("the last segment went twice, seen %0d", resent.size()));
    check(peer.rcv_nxt == start + 32'(RecordLen), $sformatf(
          "the peer holds the whole record, up to 0x%08x of 0x%08x",
          peer.rcv_nxt,
          start + 32'(RecordLen)
          ));
    if (handed != null && resent.size() == 2) begin
      progress($sformatf(
               "resend at cycle %0d, HANDBACK at cycle %0d", resent[1].last_beat_cycle, handed.cycle
               ));
      check(resent[1].last_beat_cycle < handed.cycle,
            "HANDBACK after the resend of the last segment");
    end
    if (handed != null) begin
      mz_pkg::evt_handback_b0_t b0 = handed.beats[0];
      mz_pkg::evt_handback_b1_t b1 = handed.beats[1];
      check(b0.reason == mz_pkg::HB_FIN, "HANDBACK reason FIN");
      check(b0.snd_nxt == start + 32'(RecordLen) && b0.snd_una == b0.snd_nxt, $sformatf(
            "HANDBACK snd_nxt 0x%08x and snd_una 0x%08x at the record end 0x%08x",
            b0.snd_nxt,
            b0.snd_una,
            start + 32'(RecordLen)
            ));
      check(b1.partial_bytes == 0 && b1.rec_seq == 64'(record + 1), $sformatf(
            "HANDBACK partial_bytes %0d, rec_seq %0d, expected 0 and %0d",
            b1.partial_bytes,
            b1.rec_seq,
            record + 1
            ));
    end
    done = done_of(tag);
    check(done != null && handed != null && done.cycle < handed.cycle,
          "the HOST_SEND completes before the HANDBACK");

    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
