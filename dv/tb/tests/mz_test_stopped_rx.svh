// Payload that reaches a stopped session

class mz_test_stopped_rx extends mz_recovery_test;
  localparam int Sid = 21;
  localparam int MessageLen = 6000;
  localparam int PayloadLen = 100;

  function new(mz_tb_env env);
    super.new(env, "stopped_rx");
    watchdog_cycles = 300000;
  endfunction

  function int rx_events_of(int sid);
    int count = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_RX && int'(item.beats[0][21:16]) == sid) count++;
    end
    return count;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    mz_bytes_t payload;
    logic [15:0] tag;
    logic [31:0] rcv_start;
    mz_event handed;
    longint data_end;
    cfg.mss = 1448;
    log_plain(cfg);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    rcv_start = cfg.rcv_nxt;

    // RST while a segment is on the wire, then payload right behind it
    progress("RST during a segment on the wire, then 100 bytes of payload");
    send_message(Sid, 0, MessageLen, 9, tag);
    wait_segments(Sid, 1, 5000);
    for (int i = 0; i < 5000 && env.mac_tx.current == null; i++) env.wait_cycles(1);
    check(env.mac_tx.current != null, "a segment is on the wire");
    env.peer.send_rst(Sid);
    for (int i = 0; i < PayloadLen; i++) payload.push_back(8'(i + 1));
    env.peer.send_data(Sid, payload);
    while (env.mac_rx.backlog() > 0) env.wait_cycles(1);
    data_end = env.mac_rx.history[$].last_beat_cycle;

    // The payload is neither delivered nor counted in rcv_nxt
    wait_handback(Sid, 20000, handed);
    if (handed != null) begin
      mz_pkg::evt_handback_b0_t b0 = handed.beats[0];
      progress($sformatf(
               "payload ended at cycle %0d, HANDBACK at cycle %0d with rcv_nxt 0x%08x",
               data_end,
               handed.cycle,
               b0.rcv_nxt
               ));
      check(handed.cycle > data_end + 8, "the payload reached the session while it was stopped");
      check(b0.reason == mz_pkg::HB_RST, "HANDBACK reason RST");
      check(b0.rcv_nxt == rcv_start, $sformatf(
            "HANDBACK rcv_nxt 0x%08x leaves the payload out, expected 0x%08x", b0.rcv_nxt, rcv_start
            ));
    end
    check(rx_events_of(Sid) == 0, "no RX event for the stopped session");
    drain();
    check_capture();
  endtask
endclass
