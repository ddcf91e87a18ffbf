// Three hits of one tick on one TLS session

class mz_test_ht1_three_hits extends mz_top_test;
  // Name the single case apart, so that its capture files stay apart from
  // those of the full test
  static function string case_name();
    return $test$plusargs("SECOND_ABORTED") ? "ht1_third_after_abort" : "ht1_three_hits";
  endfunction

  // Pass the name through a function, because a conditional in the argument
  // list of super.new does not build in Verilator 5.052
  function new(mz_tb_env env);
    super.new(env, case_name());
    watchdog_cycles = 400000;
  endfunction

  // Records and sequence numbers of the FIRED events of some triggers, in event order
  task fired_numbers(int trgs[$], int from, ref longint unsigned records[$],
                     ref logic [31:0] seqs[$], ref int lens[$]);
    records.delete();
    seqs.delete();
    lens.delete();
    for (int i = from; i < env.host.event_log.size(); i++) begin
      mz_event item = env.host.event_log[i];
      if (item.etype != mz_pkg::EVT_FIRED) continue;
      foreach (trgs[t]) begin
        if (int'(item.beats[0][35:24]) == trgs[t]) begin
          records.push_back(item.beats[0][127:64]);
          seqs.push_back(item.beats[1][111:80]);
          lens.push_back(t);
        end
      end
    end
  endtask

  // Hits on three templates in arming order; the one at index refused, if any, aborts
  task round(int sid, int base, int tmpls[3], int window, int refused, string label);
    logic [31:0] instr = 32'h00d40000 + 32'(base);
    int trgs[$] = '{base, base + 1, base + 2};
    int record_bytes[3];
    int leave = (refused >= 0) ? 2 : 3;
    longint tick_cycle;
    longint unsigned record_before;
    logic [31:0] seq_before;
    longint unsigned records[$];
    logic [31:0] seqs[$];
    int which[$];
    int from;
    env.peer.set_window(sid, window);
    env.wait_cycles(100);
    for (int i = 0; i < 3; i++) begin
      record_bytes[i] = env.model.templates[tmpls[i]].len + 22;
      arm_ok(base + i, tmpls[i], instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    end
    env.wait_cycles(2000);
    record_before = env.model.sessions[sid].rec_seq;
    seq_before = env.model.snd_nxt_of(sid);
    from = env.host.event_log.size();
    progress($sformatf("%s: three hits on one tick", label));
    begin
      mz_tick hit = make_tick(instr, 64'd1);
      send_tick(hit);
      tick_cycle = hit.last_beat_cycle;
    end
    env.wait_cycles(1500);
    fired_numbers(trgs, from, records, seqs, which);
    check(records.size() == leave, $sformatf(
          "%s: %0d fires left, expected %0d", label, records.size(), leave));
    if (refused >= 0)
      check(refusals_of(base + refused, 0) == 1, $sformatf(
            "%s: hit %0d refused by the window", label, refused));

    // Records and sequence numbers follow on from the session's, without a gap
    foreach (records[i]) begin
      progress(
          $sformatf(
          "%s: trigger %0d on record %0d at seq 0x%08x", label, trgs[which[i]], records[i], seqs[i]
          ));
      check(records[i] == record_before + i, $sformatf(
            "%s: fire %0d on record %0d, expected %0d", label, i, records[i], record_before + i));
      check(seqs[i] == seq_before, $sformatf(
            "%s: fire %0d at seq 0x%08x, expected 0x%08x", label, i, seqs[i], seq_before));
      seq_before = seq_before + 32'(record_bytes[which[i]]);
    end

    // The frame after an aborted one follows within 3 cycles
    if (refused >= 0) begin
      mz_frame frames[$];
      foreach (env.mac_tx.history[i]) begin
        mz_frame   frame = env.mac_tx.history[i];
        mz_segment segment = mz_parse_frame(frame.data);
        // An aborted frame may end before its ports, and this session is the only one
        if (frame.first_valid_cycle < tick_cycle || (!segment.tuple_valid && !frame.aborted) ||
            (segment.tuple_valid && segment.src_port != env.model.sessions[sid].src_port))
          continue;
        if (!frame.aborted && segment.payload.size() == 0) continue;
        frames.push_back(frame);
      end
      for (int i = 0; i + 1 < frames.size(); i++) begin
        if (frames[i].aborted) begin
          longint gap = frames[i+1].first_valid_cycle - frames[i].last_beat_cycle;
          progress($sformatf("%s: frame %0d cycles after the aborted one", label, gap));
          $display("FIGURE three_hits_after_abort_%0d_cycles %0d cycles limit 3", refused, gap);
          check(gap <= 3, $sformatf("%s: frame %0d cycles after the aborted one", label, gap));
        end
      end
    end
    env.peer.set_window(sid, 60000);
    env.wait_cycles(200);
  endtask

  task body();
    mz_session_cfg cfg = new(20);
    cfg.ts_on = 1'b1;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd60000;
    cfg.rec_seq = 9;
    tls_session(cfg, 2);
    open_session(cfg);
    load_order(130, 20, 256);
    load_order(131, 20, 120);
    load_order(132, 20, 64);

    // One record does not fit the window and aborts, the other two do. With
    // +SECOND_ABORTED only the case of an aborted second frame runs.
    if ($test$plusargs("SECOND_ABORTED")) begin
      round(20, 720, '{132, 130, 131}, 260, 1, "second aborted");
    end else begin
      round(20, 700, '{130, 131, 132}, 260, 0, "first aborted");
      round(20, 710, '{130, 131, 132}, 60000, -1, "all commit");
      round(20, 730, '{130, 131, 132}, 60000, -1, "all commit again");
    end
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
