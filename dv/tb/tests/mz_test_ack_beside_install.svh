// ACK of one session beside the install of another

class mz_test_ack_beside_install extends mz_tcp_test;
  localparam int Sid = 0;
  localparam int OtherSid = 1;
  localparam int SegmentLen = 100;
  localparam int DataLen = 50;
  // The ACK starts from 20 cycles before the install's first command word to 60 after it
  localparam int FirstOffset = -20;
  localparam int LastOffset = 60;
  localparam int Lead = 20;
  // Cycles from the install's completion to the handback
  localparam int HandbackWait = 100;

  int stale;

  function new(mz_tb_env env);
    super.new(env, "ack_beside_install");
    watchdog_cycles = 1000000;
    stale = 0;
  endfunction

  // Newest HANDBACK of a session from a place in the event log on
  task wait_handback_from(int sid, int first, int limit, output mz_event found);
    found = null;
    for (int cycle = 0; cycle < limit && found == null; cycle++) begin
      for (int i = first; i < env.host.event_log.size(); i++) begin
        mz_event item = env.host.event_log[i];
        if (item.etype == mz_pkg::EVT_HANDBACK && int'(item.beats[0][21:16]) == sid) found = item;
      end
      if (found == null) env.wait_cycles(1);
    end
    check(found != null, $sformatf("HANDBACK of session %0d within %0d cycles", sid, limit));
  endtask

  task hand_back_session(int sid, output mz_event found);
    logic [15:0] tag;
    int first = env.host.event_log.size();
    handback(sid, tag);
    expect_ok(tag, $sformatf("SESS_HANDBACK of session %0d", sid));
    wait_handback_from(sid, first, 2000, found);
  endtask

  // One point: session 0 with 100 bytes unacknowledged, its ACK offset cycles from the
  // install of session 1
  task point(int index, bit with_data, int offset);
    mz_session_cfg cfg = new(Sid);
    mz_session_cfg other = new(OtherSid);
    mz_peer_session peer;
    mz_event item;
    logic [15:0] send_tag;
    logic [15:0] install_tag;
    logic [31:0] acked;
    logic [31:0] received;
    cfg.ts_on   = 1'b0;
    other.ts_on = 1'b0;
    cfg.snd_nxt = cfg.snd_nxt + 32'(index) * 32'h0001_0000;
    cfg.rcv_nxt = cfg.rcv_nxt + 32'(index) * 32'h0001_0000;
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    env.peer.suspend_acks(Sid, 1'b1);

    // One segment, taken by the peer and not acknowledged
    acked = env.model.snd_nxt_of(Sid) + 32'(SegmentLen);
    received = cfg.rcv_nxt + (with_data ? 32'(DataLen) : 32'd0);
    send_message(Sid, 0, SegmentLen, index, send_tag);
    expect_ok(send_tag, $sformatf("HOST_SEND of %0d bytes", SegmentLen));
    for (int i = 0; i < 200 && peer.rcv_nxt != acked; i++) env.wait_cycles(1);
    check(peer.rcv_nxt == acked, $sformatf("peer took the segment up to 0x%08x", acked));
    env.wait_cycles(50);

    // The ACK and the install of session 1
    fork
      begin
        env.wait_cycles(Lead + offset);
        if (with_data) env.peer.send_data(Sid, pattern(DataLen, index));
        else env.peer.send_ack(peer);
      end
      begin
        env.wait_cycles(Lead);
        install(other, install_tag);
      end
    join
    expect_ok(install_tag, $sformatf("SESS_INSTALL of session %0d", OtherSid));
    env.wait_cycles(HandbackWait);

    // The handback reports what the ACK gave
    hand_back_session(Sid, item);
    if (item != null) begin
      bit una_ok = item.beats[0][95:64] == acked;
      bit rcv_ok = item.beats[0][127:96] == received;
      if (!una_ok || !rcv_ok) stale++;
      check(una_ok, $sformatf(
            "%s starting %0d cycles from the install: HANDBACK snd_una 0x%08x, expected 0x%08x",
            with_data ? "ACK with data" : "pure ACK",
            offset,
            item.beats[0][95:64],
            acked
            ));
      check(rcv_ok, $sformatf(
            "%s starting %0d cycles from the install: HANDBACK rcv_nxt 0x%08x, expected 0x%08x",
            with_data ? "ACK with data" : "pure ACK",
            offset,
            item.beats[0][127:96],
            received
            ));
    end
    hand_back_session(OtherSid, item);
    wait_rx_idle();
  endtask

  task body();
    int points = 0;
    for (int variant = 0; variant < 2; variant++) begin
      int stale_before = stale;
      progress(variant ? "sweep of an ACK carrying 50 bytes" : "sweep of a pure ACK");
      for (int offset = FirstOffset; offset <= LastOffset; offset++) begin
        point(points, variant == 1, offset);
        points++;
      end
      progress($sformatf(
               "%0d of %0d ACK times gave a stale HANDBACK",
               stale - stale_before,
               LastOffset - FirstOffset + 1
               ));
    end
    drain();
  endtask
endclass
