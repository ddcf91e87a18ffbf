// Second fire behind a first frame of 10 beats or fewer

class mz_test_second_fire_short extends mz_top_test;
  longint worst_gap = -1;

  function new(mz_tb_env env);
    super.new(env, "second_fire_short");
    watchdog_cycles = 300000;
  endfunction

  // Gap from the first fire frame of a session after a cycle to the next
  task measure(int sid, longint after, int frames, bit first_aborted, string label);
    mz_frame found[$];
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.first_valid_cycle < after) continue;
      segment = mz_parse_frame(frame.data);
      if (!segment.tuple_valid || segment.src_port != env.model.sessions[sid].src_port) continue;
      if (!frame.aborted && segment.payload.size() == 0) continue;
      found.push_back(frame);
    end
    check(found.size() >= 2, $sformatf("%s: two frames on the wire, saw %0d", label, found.size()));
    if (found.size() >= 2) begin
      longint gap = found[1].first_valid_cycle - found[0].last_beat_cycle;
      int beats = (found[0].size() + 7) / 8;
      check(found[0].aborted == first_aborted, $sformatf(
            "%s: first frame %s", label, first_aborted ? "aborted" : "whole"));
      check(first_aborted || beats <= frames, $sformatf(
            "%s: first frame of %0d beats, at most %0d", label, beats, frames));
      progress($sformatf(
               "%s: first frame %0d beats, second frame %0d cycles after it", label, beats, gap));
      check(gap <= 3, $sformatf("%s: second frame %0d cycles after the first", label, gap));
      if (gap > worst_gap) worst_gap = gap;
    end
  endtask

  task run_session(int sid, bit tls, int index, int base);
    mz_session_cfg cfg = new(sid);
    mz_patch_cfg none[$];
    mz_bytes_t text;
    logic [15:0] tag;
    logic [31:0] instr = 32'h00d30000 + 32'(sid);
    mz_tick hit;
    int fired_before;
    string label = tls ? "TLS" : "plain";
    cfg.ts_on = 1'b0;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd60000;
    cfg.rec_seq = 0;
    if (tls) tls_session(cfg, index);
    open_session(cfg);
    for (int b = 0; b < 4; b++) text.push_back(8'h61 + 8'(b));
    template_load(base, sid, text, none, 256 * (base % 64), tag);
    expect_ok(tag, "TMPL_LOAD of a 4-byte body");
    load_order(base + 1, sid, 120);

    // Both leave: 54 header bytes and a 4-byte body (26 bytes of record on TLS)
    arm_ok(base, base, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(base + 1, base + 1, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);
    fired_before = count_events(mz_pkg::EVT_FIRED);
    hit = make_tick(instr, 64'd1);
    send_tick(hit);
    wait_events(mz_pkg::EVT_FIRED, fired_before + 2, 3000);
    env.wait_cycles(100);
    measure(sid, hit.last_beat_cycle, 10, 1'b0, $sformatf("%s, both commit", label));

    // Again on the next records
    env.wait_cycles(2000);
    fired_before = count_events(mz_pkg::EVT_FIRED);
    hit = make_tick(instr, 64'd1);
    send_tick(hit);
    wait_events(mz_pkg::EVT_FIRED, fired_before + 2, 3000);
    env.wait_cycles(100);
    measure(sid, hit.last_beat_cycle, 10, 1'b0, $sformatf("%s, next records", label));
  endtask

  task body();
    run_session(12, 1'b0, 0, 100);
    run_session(13, 1'b1, 4, 110);
    run_session(14, 1'b1, 5, 120);
    if (worst_gap >= 0)
      $display("FIGURE second_fire_short_first_gap_cycles %0d cycles limit 3", worst_gap);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
