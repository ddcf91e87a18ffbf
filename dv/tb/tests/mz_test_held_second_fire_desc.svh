// Held fire, queued message and a later fire against few descriptors

class mz_test_held_second_fire_desc extends mz_wire_test;
  localparam bit Formal = mz_pkg::CfgSessions == 4;
  localparam int Sid = 1;
  localparam int Tmpl = 1;
  localparam int FirstTrg = 0;
  localparam int SecondTrg = 1;
  localparam logic [31:0] FirstInstr = 32'h00c2_0001;
  localparam logic [31:0] SecondInstr = 32'h00c2_0002;
  localparam int Mss = 100;
  localparam int FirstLen = 2 * Mss;
  localparam int SecondLen = 60;
  localparam int TemplateLen = 30;
  // Peer ACKs: none until the fires have their outcomes, or a random delay in a range
  localparam int AckShortest[5] = '{-1, 1, 40, 150, 300};
  localparam int AckLongest[5] = '{-1, 10, 80, 250, 400};
  // Cycles from the first offer of the first message's last segment to the first tick, and
  // from the first tick to the second
  localparam int Offsets[2] = '{0, 8};
  localparam int SecondDelays[3] = '{20, 80, 200};
  // Cycles without ACKs before they are let through
  localparam int Withheld = 1500;

  function new(mz_tb_env env);
    super.new(env, "held_second_fire_desc");
    watchdog_cycles = 600000;
  endfunction

  // FIRED and REFUSED events of a trigger after a cycle
  function void outcomes_after(int trg, longint after, ref mz_event found[$]);
    mz_event all[$];
    fire_events(trg, all);
    found.delete();
    foreach (all[i]) if (all[i].cycle > after) found.push_back(all[i]);
  endfunction

  function bit both_decided(longint after);
    mz_event first [$];
    mz_event second[$];
    outcomes_after(FirstTrg, after, first);
    outcomes_after(SecondTrg, after, second);
    return first.size() > 0 && second.size() > 0;
  endfunction

  function string outcome_text(mz_event item);
    if (item.etype == mz_pkg::EVT_FIRED) return "FIRED";
    return $sformatf("REFUSED reason %0d", int'(item.beats[0][39:36]));
  endfunction

  // The second message is written with the first, or right after the first tick, so that it
  // cannot start ahead of the held fire
  task round(int index, int ack_mode, int offset, int second_delay, bit late_second);
    mz_peer_session peer = env.peer.by_sid(Sid);
    string label = $sformatf("round %0d", index);
    logic [31:0] start = env.model.snd_nxt_of(Sid);
    longint begin_cycle = mz_now();
    mz_tick first_hit = make_tick(FirstInstr, 64'd1);
    mz_tick second_hit = make_tick(SecondInstr, 64'd1);
    mz_frame last = null;
    mz_event first[$];
    mz_event second[$];
    logic [15:0] first_tag;
    logic [15:0] second_tag;

    progress($sformatf(
             "%s: %s, messages of %0d and %0d bytes (the second %s), first tick %0d cycles into the last segment, second %0d cycles later",
             label,
             (AckShortest[ack_mode] < 0) ? "no ACKs" : $sformatf(
                 "ACKs %0d to %0d cycles late", AckShortest[ack_mode], AckLongest[ack_mode]
             ),
             FirstLen,
             SecondLen,
             late_second ? "after the first tick" : "with the first",
             offset,
             second_delay
             ));
    if (AckShortest[ack_mode] < 0) env.peer.suspend_acks(Sid, 1'b1);
    else late_acks(Sid, AckShortest[ack_mode], AckLongest[ack_mode]);
    send_message(Sid, 0, FirstLen, 2 * index, first_tag);
    if (!late_second) send_message(Sid, 512, SecondLen, 2 * index + 1, second_tag);

    // The first fire held behind the message's last segment, and a later one
    for (int i = 0; i < 5000 && last == null; i++) begin
      mz_frame offered;
      env.wait_cycles(1);
      offered = env.mac_tx.current;
      if (offered == null || offered.first_valid_cycle <= begin_cycle) continue;
      if (session_frames(Sid, 1'b1, begin_cycle).size() == 1) last = offered;
    end
    check(last != null, $sformatf("%s: the last segment of the first message started", label));
    if (last == null) return;
    env.wait_cycles(offset);
    send_tick(first_hit);
    if (late_second) send_message(Sid, 512, SecondLen, 2 * index + 1, second_tag);
    env.wait_cycles(second_delay);
    send_tick(second_hit);

    // Let ACKs through once the fires are decided, or after a while
    for (int i = 0; i < Withheld && !both_decided(begin_cycle); i++) env.wait_cycles(1);
    if (AckShortest[ack_mode] < 0) begin
      env.peer.suspend_acks(Sid, 1'b0);
      env.peer.send_ack(peer);
    end else stop_late_acks(Sid);
    for (int i = 0; i < 8000 && !both_decided(begin_cycle); i++) env.wait_cycles(1);
    expect_ok(first_tag, $sformatf("%s: first HOST_SEND", label));
    expect_ok(second_tag, $sformatf("%s: second HOST_SEND", label));
    drain();
    for (int i = 0; i < 2000 && peer.rcv_nxt != env.model.snd_nxt_of(Sid); i++) env.wait_cycles(1);
    env.peer.send_ack(peer);
    drain();

    // The case: the first tick ended while the last segment was offered
    check(mz_parse_frame(last.data
          ).seq == start + 32'(Mss) && first_hit.last_beat_cycle >= last.first_valid_cycle &&
              first_hit.last_beat_cycle <= last.last_beat_cycle,
          $sformatf(
          "%s: first tick at cycle %0d within the last segment, cycles %0d to %0d",
          label,
          first_hit.last_beat_cycle,
          last.first_valid_cycle,
          last.last_beat_cycle
          ));

    // Each fire ends in exactly one outcome, and a refusal names DESC. The model judges
    // whether a descriptor was free by the guide's count.
    outcomes_after(FirstTrg, begin_cycle, first);
    outcomes_after(SecondTrg, begin_cycle, second);
    check(first.size() == 1, $sformatf(
          "%s: one outcome of the held fire (trigger %0d), saw %0d", label, FirstTrg, first.size()
          ));
    check(
        second.size() == 1, $sformatf(
        "%s: one outcome of the later fire (trigger %0d), saw %0d", label, SecondTrg, second.size()
        ));
    foreach (first[i]) begin
      progress($sformatf(
               "%s: held fire %s at cycle %0d", label, outcome_text(first[i]), first[i].cycle));
      check(
          first[i].etype == mz_pkg::EVT_FIRED || int'(first[i].beats[0][39:36]) == mz_pkg::RSN_DESC,
          $sformatf(
          "%s: the held fire ended with %s, FIRED or DESC allowed", label, outcome_text(first[i])));
    end
    foreach (second[i]) begin
      progress($sformatf(
               "%s: later fire %s at cycle %0d", label, outcome_text(second[i]), second[i].cycle));
      check(
          second[i].etype == mz_pkg::EVT_FIRED ||
                int'(second[i].beats[0][39:36]) == mz_pkg::RSN_DESC,
          $sformatf(
          "%s: the later fire ended with %s, FIRED or DESC allowed", label, outcome_text(second[i])
          ));
    end
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    int index = 0;
    check(Formal, "the test runs on the formal build, with 4 descriptors a session");
    cfg.mss = Mss;
    cfg.peer_wscale = 4;
    cfg.peer_wnd = 16'hffff;
    cfg.cwnd_floor = 255;
    log_plain(cfg);
    open_session(cfg);
    plain_template(Tmpl, Sid, TemplateLen, 256);
    arm_ok(FirstTrg, Tmpl, FirstInstr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(SecondTrg, Tmpl, SecondInstr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // No fire waits long enough here for STALE
    write_reg(12'h048, 32'd60000);

    // Whether an ACK frees a descriptor before a fire's check is a race, so the events decide
    // the outcomes and the model judges each against the guide
    env.model.open_outcomes = 1'b1;

    // The MAC takes every beat
    env.mac_tx.pace_enable  = 1'b0;
    env.wait_cycles(1000);
    for (int late_second = 0; late_second < 2; late_second++)
      foreach (AckShortest[a])
        foreach (Offsets[o]) begin
          round(index, a, Offsets[o], SecondDelays[index%3], late_second == 1);
          index++;
          env.wait_cycles(300);
        end
    drain();
    check_capture();
  endtask
endclass
