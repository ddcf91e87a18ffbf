// Re-arm after a TLS host send

class mz_test_rearm_after_host_send extends mz_top_test;
  localparam int Sid = 12;
  localparam int Templates = 16;
  localparam int FirstTemplate = 200;
  localparam int MessageOffset = 40960;
  localparam int MessageBytes = 64;
  // Tick placed so that a fire on the message's record plus two can start about 145 cycles after
  // the message's first beat: 87 cycles, at most 12 to the wire and 43 beats of the fire ahead
  localparam int TickAfterMessage = 87;
  localparam int Limit = 160;

  function new(mz_tb_env env);
    super.new(env, "rearm_after_host_send");
    watchdog_cycles = 400000;
  endfunction

  function mz_frame frame_of(int trg);
    foreach (env.scoreboard.fire_frames[i])
    if (env.scoreboard.fire_triggers[i] == trg) return env.scoreboard.fire_frames[i];
    return null;
  endfunction

  // First whole frame with payload of the session offered at or after a cycle
  function mz_frame payload_frame_after(longint cycle);
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.first_valid_cycle < cycle || frame.aborted) continue;
      segment = mz_parse_frame(frame.data);
      if (segment.valid && segment.payload.size() > 0 &&
          segment.src_port == env.model.sessions[Sid].src_port)
        return frame;
    end
    return null;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_bytes_t message;
    longint worst = -1;
    longint worst_gap = -1;

    // Take every beat at once, so frame lengths are the engine's own
    env.mac_tx.pace_enable = 1'b0;

    // One TLS session with 16 armed 256-byte templates
    cfg.ts_on = 1'b1;
    cfg.rec_seq = 64'd11;
    tls_session(cfg, 6);
    open_session(cfg);
    for (int k = 0; k < Templates; k++) begin
      load_order(FirstTemplate + k, Sid, 256);
      // A holder trigger keeps the template armed while the others fire
      arm_ok(1000 + k, FirstTemplate + k, 32'h00c00000 + 32'(k), 64'd0, 1, mz_pkg::SPEC_HEADER,
             1'b1, mz_pkg::COND_ANY);
    end
    for (int i = 0; i < MessageBytes; i++) message.push_back(8'(8'h30 + i % 10));
    write_buffer(MessageOffset, message);
    env.wait_cycles(4000);

    // Each round takes one record for the message and fires template k on the record after next
    for (int k = 0; k < Templates; k++) begin
      logic [31:0] instr = 32'h00c10000 + 32'(k);
      int pre_trg = 1100 + 2 * k;
      int main_trg = pre_trg + 1;
      mz_tick hit = make_tick(instr, 64'd1);
      logic [15:0] tag;
      longint sent;
      mz_frame start;
      mz_frame pre;
      mz_frame main;
      int fired_before;
      arm_ok(pre_trg, FirstTemplate + (k + 1) % Templates, instr, 64'd0, 1, mz_pkg::SPEC_HEADER,
             1'b1, mz_pkg::COND_ANY);
      arm_ok(main_trg, FirstTemplate + k, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      env.wait_cycles(300);

      // Find the message's first beat
      start = null;
      sent  = mz_now();
      host_send(Sid, MessageOffset, MessageBytes, 1'b0, tag);
      for (int i = 0; i < 3000 && start == null; i++) begin
        env.wait_cycles(1);
        start = payload_frame_after(sent);
      end
      if (start == null) begin
        check(1'b0, $sformatf("round %0d: the host message left within 3000 cycles", k));
        break;
      end

      // Fire the template ahead, then template k on the record two after the message's
      fired_before = count_events(mz_pkg::EVT_FIRED);
      while (mz_now() < start.first_valid_cycle + TickAfterMessage - 2) env.wait_cycles(1);
      send_tick(hit);
      wait_events(mz_pkg::EVT_FIRED, fired_before + 2, 3000);
      expect_ok(tag, $sformatf("round %0d: HOST_SEND", k));
      pre  = frame_of(pre_trg);
      main = frame_of(main_trg);
      if (pre == null || main == null) begin
        check(1'b0, $sformatf("round %0d: both fire frames whole on the wire", k));
        break;
      end
      begin
        longint ready = main.first_valid_cycle - start.first_valid_cycle;
        longint gap = main.first_valid_cycle - pre.last_beat_cycle;
        progress($sformatf(
                 "template %0d: fire on the record two after the message started %0d cycles after its first beat, %0d cycles after the fire ahead",
                 FirstTemplate + k,
                 ready,
                 gap
                 ));
        check(ready <= Limit, $sformatf(
              "template %0d fireable after %0d cycles", FirstTemplate + k, ready));
        check(gap <= 3, $sformatf(
              "template %0d: %0d cycles behind the fire ahead", FirstTemplate + k, gap));
        if (ready > worst) worst = ready;
        if (gap > worst_gap) worst_gap = gap;
      end
      env.wait_cycles(1000);
    end

    // Report only measured figures
    if (worst >= 0)
      $display("FIGURE rearm_after_host_send_cycles %0d cycles limit %0d", worst, Limit);
    if (worst_gap >= 0)
      $display("FIGURE rearm_after_host_send_gap_cycles %0d cycles limit 3", worst_gap);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
