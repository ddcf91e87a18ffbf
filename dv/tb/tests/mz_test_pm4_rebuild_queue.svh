// Keystream rebuilds behind two fires and a host message

class mz_test_pm4_rebuild_queue extends mz_race_test;
  localparam int Sid = 48;
  localparam int Templates = 16;
  localparam int Body = 256;
  localparam int MessageLen = 1000;
  localparam logic [31:0] PairInstr = 32'h00a40048;
  localparam logic [31:0] NextInstr = 32'h00a40148;

  function new(mz_tb_env env);
    super.new(env, "pm4_rebuild_queue");
    watchdog_cycles = 600000;
    tls_mode = 1'b1;
  endfunction

  // Two fires of one tick, a message queued behind them, then a third fire
  task round(int index, int next_delay);
    mz_tick pair = make_tick(PairInstr, 64'd1);
    mz_tick next = make_tick(NextInstr, 64'd1);
    logic [15:0] tag;
    logic [31:0] message_seq;
    longint unsigned rec_first = env.model.sessions[Sid].rec_seq;
    int fired = count_events(mz_pkg::EVT_FIRED);
    longint started = -1;
    progress($sformatf(
             "round %0d: records %0d to %0d, third fire %0d cycles after the message starts",
             index,
             rec_first,
             rec_first + 3,
             next_delay
             ));
    write_buffer(16384 + 2048 * (index % 4), pattern(MessageLen, index));
    send_tick(pair);
    // The model starts the message once the wire shows it, behind the pair's fires
    message_seq = env.model.snd_nxt_of(Sid);
    host_send(Sid, 16384 + 2048 * (index % 4), MessageLen, 1'b0, tag);

    // Wait for the message's first segment on the wire
    for (int i = 0; i < 5000 && started < 0; i++) begin
      mz_frame_q frames = frames_at(Sid, message_seq, pair.last_beat_cycle);
      if (frames.size() > 0) started = frames[0].first_valid_cycle;
      else env.wait_cycles(1);
    end
    check(started >= 0, $sformatf("round %0d: the message started", index));
    while (mz_now() < started + next_delay) env.wait_cycles(1);
    send_tick(next);
    wait_events(mz_pkg::EVT_FIRED, fired + 3, 20000);
    expect_ok(tag, $sformatf("round %0d: HOST_SEND behind the pair", index));
    wait_rx_idle();
    wait_acked(Sid);
    check_stream(Sid, $sformatf("round %0d", index));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    int delays[6] = '{0, 5, 20, 60, 120, 250};
    cfg.mss = 1448;
    session_mode(cfg, 0);
    open_session(cfg);

    // Sixteen armed templates keep the rebuild busy
    for (int tmpl = 0; tmpl < Templates; tmpl++) load_order(100 + tmpl, Sid, Body);
    arm_ok(1800, 100, PairInstr, 64'd0, 100, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1801, 101, PairInstr, 64'd0, 100, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1802, 102, NextInstr, 64'd0, 100, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    for (int tmpl = 3; tmpl < Templates; tmpl++)
      arm_ok(1800 + tmpl, 100 + tmpl, 32'h00a50000 + 32'(tmpl), 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);

    // A wait limit far above the rebuild time, so the third fire must wait and go
    write_reg(12'h048, 20000);
    foreach (delays[i]) round(i, delays[i]);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
