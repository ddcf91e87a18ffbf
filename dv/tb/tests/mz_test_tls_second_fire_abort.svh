// Second TLS fire behind an aborted first

class mz_test_tls_second_fire_abort extends mz_top_test;
  bit missed;

  function new(mz_tb_env env);
    super.new(env, "tls_second_fire_abort");
    watchdog_cycles = 300000;
    missed = 1'b0;
  endfunction

  // First frame after a cycle, whole or aborted, of one session
  function mz_frame frame_after(longint cycle, int sid, bit want_aborted);
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.first_valid_cycle < cycle || frame.aborted != want_aborted) continue;
      segment = mz_parse_frame(frame.data);
      // An aborted frame may end before its ports
      if (!want_aborted && (!segment.valid || segment.payload.size() == 0)) continue;
      if (segment.tuple_valid && segment.src_port != env.model.sessions[sid].src_port) continue;
      return frame;
    end
    return null;
  endfunction

  task run_session(int sid, int index, string label);
    mz_session_cfg cfg = new(sid);
    logic [31:0] instr = 32'h00d20000 + 32'(sid);
    mz_tick hit = make_tick(instr, 64'd1);
    logic [31:0] seq_before;
    longint unsigned record_before;
    mz_frame first;
    mz_frame second;
    int base = 16 * sid;
    cfg.ts_on = 1'b1;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd300;
    cfg.rec_seq = 64'd5;
    tls_session(cfg, index);
    open_session(cfg);
    load_order(base, sid, 256);
    load_order(base + 1, sid, 120);

    // Arm both and let the precompute finish before the tick
    arm_ok(base, base, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(base + 1, base + 1, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.peer.set_window(sid, 260);
    env.wait_cycles(2000);

    // The 278-byte record does not fit 260 bytes, the 142-byte one does
    progress($sformatf("%s: two hits, the first refused by the peer window", label));
    seq_before = env.model.snd_nxt_of(sid);
    record_before = env.model.sessions[sid].rec_seq;
    send_tick(hit);
    env.wait_cycles(600);
    check(refusals_of(base, 0) == 1, $sformatf("%s: first hit refused with PEER_WINDOW", label));
    check(fires_of(base + 1) == 1, $sformatf("%s: second hit fired", label));
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == base + 1) begin
        check(item.beats[1][111:80] == seq_before, $sformatf(
              "%s: second frame on the first frame's sequence number", label));
        check(item.beats[0][127:64] == record_before, $sformatf(
              "%s: second frame on record %0d, saw %0d", label, record_before, item.beats[0][127:64]
              ));
      end
    end

    // Gap from the aborted frame's last beat
    first = frame_after(hit.last_beat_cycle, sid, 1'b1);
    check(first != null, $sformatf("%s: first frame aborted on the wire", label));
    if (first != null) begin
      check(first.size() <= 56, $sformatf(
            "%s: abort by the checksum beat, %0d bytes", label, first.size()));
      second = frame_after(first.last_beat_cycle, sid, 1'b0);
    end
    check(second != null, $sformatf("%s: second frame on the wire", label));
    if (second != null) begin
      longint gap = second.first_valid_cycle - first.last_beat_cycle;
      progress($sformatf("%s: second frame %0d cycles after the aborted one", label, gap));
      $display("FIGURE tls_second_fire_after_abort_%s_cycles %0d cycles limit 3", label, gap);
      if (gap > 3) missed = 1'b1;
    end else missed = 1'b1;
  endtask

  task body();
    run_session(4, 2, "aes128");
    run_session(5, 3, "aes256");
    check(!missed, "second frame within 3 cycles of the aborted first on both key sizes");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
