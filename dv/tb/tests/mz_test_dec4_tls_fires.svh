// TLS fire pairs

class mz_test_dec4_tls_fires extends mz_top_test;
  longint worst_gap = -1;

  function new(mz_tb_env env);
    super.new(env, "dec4_tls_fires");
    watchdog_cycles = 400000;
  endfunction

  task pair(logic [31:0] instr, int base, string what);
    mz_tick hit = make_tick(instr, 64'd1);
    int frames_before = env.scoreboard.fire_frames.size();
    int fired_before = count_events(mz_pkg::EVT_FIRED);
    progress(what);
    send_tick(hit);
    wait_events(mz_pkg::EVT_FIRED, fired_before + 2, 20000);
    env.wait_cycles(50);
    if (env.scoreboard.fire_frames.size() >= frames_before + 2) begin
      mz_frame first = env.scoreboard.fire_frames[frames_before];
      mz_frame second = env.scoreboard.fire_frames[frames_before+1];
      longint  gap = second.first_valid_cycle - first.last_beat_cycle;
      if (gap > worst_gap) worst_gap = gap;
      check(gap <= 3, $sformatf("%s: second frame %0d cycles after the first", what, gap));
    end else check(1'b0, $sformatf("%s: two fire frames", what));
  endtask

  task body();
    mz_session_cfg aes128 = new(24);
    mz_session_cfg aes256 = new(25);
    mz_bytes_t message;
    logic [15:0] tag;
    aes128.rec_seq = 0;
    aes128.ts_on = 1'b1;
    aes128.mss = 300;
    tls_session(aes128, 4);
    open_session(aes128);
    aes256.rec_seq = 0;
    aes256.vlan_on = 1'b1;
    tls_session(aes256, 5);
    open_session(aes256);
    for (int sid = 24; sid < 26; sid++) begin
      load_order(2 * sid, sid, 256);
      load_order(2 * sid + 1, sid, 256);
      arm_ok(2400 + 2 * sid, 2 * sid, 32'h00e60000 + 32'(sid), 64'd0, 4, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);
      arm_ok(2401 + 2 * sid, 2 * sid + 1, 32'h00e60000 + 32'(sid), 64'd0, 4, mz_pkg::SPEC_HEADER,
             1'b1, mz_pkg::COND_ANY);
    end

    // Back-to-back pairs consume records faster than a lazy rebuild would allow
    for (int round = 0; round < 3; round++) begin
      pair(32'h00e60018, 0, $sformatf("AES-128 pair %0d", round));
      pair(32'h00e60019, 0, $sformatf("AES-256 pair %0d", round));
    end

    // A tick during a started 1,024-byte message
    for (int i = 0; i < 1024; i++) message.push_back(8'(i ^ 8'h5a));
    write_buffer(40960, message);
    begin
      int segments_before = env.peer.by_sid(24).whole_segments;
      host_send(24, 40960, 1024, 1'b0, tag);
      for (int i = 0; i < 3000 && env.peer.by_sid(24).whole_segments == segments_before; i++)
      env.wait_cycles(1);
    end
    pair(32'h00e60018, 0, "AES-128 pair during a host message");
    expect_ok(tag, "HOST_SEND");
    // Report only a measured figure

    if (worst_gap >= 0) $display("FIGURE tls_second_fire_gap_cycles %0d cycles limit 3", worst_gap);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
