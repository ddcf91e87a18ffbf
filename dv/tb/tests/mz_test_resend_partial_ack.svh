// Resend of a partly acknowledged segment with the ring nearly full

class mz_test_resend_partial_ack extends mz_recovery_test;
  localparam int Sid = 34;
  localparam int Trg = 3400;
  localparam logic [31:0] Instr = 32'h00a2_0034;
  localparam int TickCycles = 100;
  localparam int RingLog2 = 12;
  localparam int Body = 200;
  localparam int Mss = 1000;
  // Bytes in flight from the segment's start after the fill, below the 4,096-byte ring
  localparam int Filled = 3996;
  localparam int HeldWrites = 5000;

  function new(mz_tb_env env);
    super.new(env, "resend_partial_ack");
    watchdog_cycles = 600000;
  endfunction

  task fire_one();
    int fired = count_events(mz_pkg::EVT_FIRED);
    send_tick(make_tick(Instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, fired + 1, 3000);
  endtask

  function void report_fill(logic [31:0] first_seq);
    progress($sformatf(
             "%0d of %0d ring bytes in flight from 0x%08x, %0d writes open",
             env.model.snd_nxt_of(
                 Sid
             ) - first_seq,
             1 << RingLog2,
             first_seq,
             env.ddr.writes_accepted - env.ddr.write_bursts_done
             ));
  endfunction

  function void hold_writes();
    env.ddr.write_latency_min = HeldWrites;
    env.ddr.write_latency_max = HeldWrites;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    logic [31:0] first_seq;
    logic [31:0] acked;
    logic [15:0] fill_tag;
    logic [15:0] late_tag;
    int len = wire_len(Body);
    longint partial_cycle;
    longint full_cycle;
    logic [31:0] full_ack;
    mz_frame full_frame;
    mz_frame_q copies;
    mz_frame_q late;
    set_timers(TickCycles, 60, 40, 1000, 8);
    cfg.mss = Mss;
    cfg.ring_log2 = RingLog2;
    session_mode(cfg, 7);
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    load_order(Sid, Sid, Body);
    arm_ok(Trg, Sid, Instr, 64'd0, 40, mz_pkg::SPEC_NONE, 1'b1, mz_pkg::COND_ANY);

    // One fired segment, of which the peer acknowledges three quarters
    progress("fire a segment and acknowledge part of it");
    env.peer.suspend_acks(Sid, 1'b1);
    first_seq = env.model.snd_nxt_of(Sid);
    fire_one();
    wait_segments(Sid, 1, 3000);
    for (int i = 0; i < 2000 && env.ddr.write_resp_queue.size() > 0; i++) env.wait_cycles(1);
    env.wait_cycles(100);
    acked = first_seq + 32'(3 * len / 4);
    partial_ack(Sid, acked);
    wait_rx_idle();
    partial_cycle = mz_now();

    // Fill the ring behind it, the last writes held past the timeout, then add one more
    // segment that needs the acknowledged part of the segment's ring space. Only the last
    // fires are held, because 16 open writes would stop the fill.
    if (tls_mode) begin
      progress("fill the ring with fired records");
      while (env.model.snd_nxt_of(
          Sid
      ) - first_seq + 32'(len) <= 32'(Filled)) begin
        if (env.model.snd_nxt_of(Sid) - first_seq + 32'(4 * len) > 32'(Filled)) hold_writes();
        fire_one();
      end
      report_fill(first_seq);
      progress("one more fire needs the acknowledged part");
      begin
        int refused = count_events(mz_pkg::EVT_REFUSED);
        send_tick(make_tick(Instr, 64'd1));
        wait_events(mz_pkg::EVT_REFUSED, refused + 1, 3000);
        check(refusals_of(Trg, 2) == 1, "the fire past the ring is refused with RING");
      end
    end else begin
      progress("fill the ring with a host message");
      hold_writes();
      send_message(Sid, 0, Filled - len, 2, fill_tag);
      expect_ok(fill_tag, "HOST_SEND that fills the ring");
      report_fill(first_seq);
      progress("one more message needs the acknowledged part");
      send_message(Sid, 4096, len, 3, late_tag);
    end

    // The timeout resends the whole segment from its first byte
    for (int i = 0; i < 40000 && frames_at(Sid, first_seq).size() < 2; i++) env.wait_cycles(1);
    copies = frames_at(Sid, first_seq);
    check(copies.size() == 2, $sformatf(
          "segment at 0x%08x sent %0d times, expected twice", first_seq, copies.size()));
    env.keylog.induced(Sid, first_seq);
    if (copies.size() == 2) begin
      check(payload_of(copies[1]) == payload_of(copies[0]), $sformatf(
            "resend of 0x%08x carries the %0d bytes first sent", first_seq, len));
      progress($sformatf(
               "resend at cycle %0d, %0d cycles after the partial ACK",
               copies[1].first_valid_cycle,
               copies[1].first_valid_cycle - partial_cycle
               ));
    end
    env.ddr.write_latency_min = 10;
    env.ddr.write_latency_max = 30;

    // Everything acknowledged at once; only now may the ring space be used again
    progress("acknowledge everything sent");
    env.peer.suspend_acks(Sid, 1'b0);
    full_ack = peer.rcv_nxt;
    env.peer.send_ack(peer);
    wait_rx_idle();

    // Take the cycle of the full ACK itself, because the late segment's own ACK can follow it
    full_frame = peer_ack_of(Sid, full_ack, partial_cycle);
    check(full_frame != null, $sformatf("the peer acknowledged 0x%08x", full_ack));
    full_cycle = (full_frame != null) ? full_frame.last_beat_cycle : mz_now();
    if (tls_mode) fire_one();
    else expect_ok(late_tag, "HOST_SEND behind the partly acknowledged segment");
    late = session_frames(Sid, 1'b1, partial_cycle);
    foreach (late[i]) begin
      mz_segment segment = mz_parse_frame(late[i].data);
      if ($signed(segment.seq + 32'(segment.payload.size()) - (first_seq + 32'(1 << RingLog2))) > 0)
        check(late[i].first_valid_cycle > full_cycle, $sformatf(
              "frame at 0x%08x reuses ring space of 0x%08x before it was wholly acknowledged",
              segment.seq,
              first_seq
              ));
    end
    wait_acked(Sid);
    check_stream(Sid, "after the resend");
    check(env.ddr.hazard_errors == 0, "no read overlapped an open write");
    drain();
    check_capture();
    if (tls_mode) check_records(1'b1);
    else run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask
endclass
