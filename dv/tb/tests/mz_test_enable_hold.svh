// Ticks and frames held while CTRL.enable is 0

class mz_test_enable_hold extends mz_top_test;
  localparam int Sid = 6;
  localparam int Tmpl = 22;
  localparam int Trg = 320;
  localparam logic [31:0] Instr = 32'h0051_00a7;
  localparam int OffCycles = 100;
  localparam int HeldCycles = 400;
  localparam int PeerBytes = 100;

  function new(mz_tb_env env);
    super.new(env, "enable_hold");
  endfunction

  function mz_bytes_t payload(int count, int seed);
    mz_bytes_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(8'(i * 5 + seed * 41));
    return bytes;
  endfunction

  // A frame of the session on the wire acknowledges a sequence number
  function bit acked(logic [31:0] ack);
    foreach (env.mac_tx.history[i]) begin
      mz_segment segment = mz_parse_frame(env.mac_tx.history[i].data);
      if (segment.valid && segment.src_port == env.model.sessions[Sid].src_port &&
          segment.ack == ack)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_tick hit = make_tick(Instr, 64'd5);
    int taken = 0;
    int frame_beats = 0;
    bit watching = 1'b1;
    int frames_before;
    longint held_until;
    open_session(cfg);
    load_order(Tmpl, Sid, 96);
    arm_ok(Trg, Tmpl, Instr, 64'd5, 20, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(200);

    // Clear CTRL.enable, then offer a matching tick
    progress("CTRL.enable cleared");
    write_reg(12'h008, 32'h0);
    env.wait_cycles(OffCycles);
    frames_before = env.mac_tx.history.size();
    fork
      send_tick(hit);
      while (watching) begin
        env.wait_cycles(1);
        if (env.feed.vif.tvalid && env.feed.vif.tready) taken++;
        if (env.mac_tx.vif.tvalid) frame_beats++;
      end
    join_none
    env.wait_cycles(HeldCycles);
    watching   = 1'b0;
    held_until = mz_now();
    progress($sformatf(
             "tick offered for %0d cycles: %0d beats taken, %0d frame beats valid",
             HeldCycles,
             taken,
             frame_beats
             ));
    check(taken == 0, $sformatf(
          "s_axis_tick_tready stays low while CTRL.enable is 0, %0d beats taken", taken));
    check(frame_beats == 0 && env.mac_tx.history.size() == frames_before, $sformatf(
          "no frame starts while CTRL.enable is 0, %0d beats valid", frame_beats));
    check(fires_of(Trg) == 0, $sformatf("no FIRED while CTRL.enable is 0, saw %0d", fires_of(Trg)));

    // Set CTRL.enable; the held tick is taken and fires
    progress("CTRL.enable set");
    write_reg(12'h008, 32'h1);
    wait_events(mz_pkg::EVT_FIRED, 1, 2000);
    check(
        hit.last_beat_cycle >= held_until, $sformatf(
        "tick taken at cycle %0d, after the hold that ended at %0d", hit.last_beat_cycle, held_until
        ));
    env.wait_cycles(200);

    // Clear CTRL.enable again, then send two segments that the engine must acknowledge
    progress("CTRL.enable cleared, two segments from the peer");
    write_reg(12'h008, 32'h0);
    env.wait_cycles(OffCycles);
    frames_before = env.mac_tx.history.size();
    frame_beats = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        env.wait_cycles(1);
        if (env.mac_tx.vif.tvalid) frame_beats++;
      end
    join_none
    env.peer.send_data(Sid, payload(PeerBytes, 1));
    env.peer.send_data(Sid, payload(PeerBytes, 2));
    env.wait_cycles(HeldCycles);
    watching = 1'b0;
    progress($sformatf("%0d frame beats valid while CTRL.enable was 0", frame_beats));
    check(frame_beats == 0 && env.mac_tx.history.size() == frames_before, $sformatf(
          "no ACK starts while CTRL.enable is 0, %0d beats valid", frame_beats));

    // Set CTRL.enable; the ACK goes
    progress("CTRL.enable set");
    write_reg(12'h008, 32'h1);
    env.wait_cycles(HeldCycles);
    check(acked(env.peer.by_sid(Sid).snd_nxt), "the engine acknowledges both segments");
    drain();
    check(frames_of(Trg) == 1, $sformatf("1 fire frame, saw %0d", frames_of(Trg)));
    check_capture();
  endtask
endclass
