// Plain fires behind an aborted frame at the formal size

class mz_test_formal_fire_behind_frame extends mz_top_test;
  localparam int Sid = 2;
  localparam logic [31:0] Instr = 32'h0000_9b41;
  localparam int Rounds = 39;
  localparam int MaxAckToTick = 12;

  function new(mz_tb_env env);
    super.new(env, "formal_fire_behind_frame");
    watchdog_cycles = 400000;
  endfunction

  task load(int tmpl, int len, int offset);
    mz_patch_cfg patches[$];
    mz_bytes_t text = order_body(len, Sid);
    logic [15:0] tag;
    patches.push_back(mz_patch(20, 4, mz_pkg::PATCH_BIN_CTR, 0));
    patches.push_back(mz_patch(40, 8, mz_pkg::PATCH_ASCII_CTR, 1));
    template_load(tmpl, Sid, text, patches, offset, tag);
    expect_ok(tag, $sformatf("TMPL_LOAD of template %0d, %0d bytes", tmpl, len));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_peer_session peer;
    int lengths[2];
    int kills = 0;
    cfg.mss = 1460;
    cfg.cwnd_floor = 200;
    open_session(cfg);
    peer = env.peer.by_sid(Sid);
    lengths[0] = 220 + int'(env.prng.word() % 37);
    lengths[1] = 150 + int'(env.prng.word() % 107);
    load(0, lengths[0], 0);
    load(1, lengths[1], 512);
    arm_ok(0, 0, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(1, 1, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    progress($sformatf("templates of %0d and %0d bytes on one instrument", lengths[0], lengths[1]));

    // Take every beat at once, so the checksum beat comes as early as it can
    env.mac_tx.pace_enable = 1'b0;

    // The peer acknowledges only when told, and each ACK meets a tick
    env.model.open_outcomes = 1'b1;
    peer.ack_suspended = 1'b1;
    send_tick(make_tick(Instr, 64'd0));
    wait_events(mz_pkg::EVT_FIRED, 2, 3000);
    for (int round = 1; round <= Rounds; round++) begin
      int outcomes_before = count_events(mz_pkg::EVT_FIRED) + count_events(mz_pkg::EVT_REFUSED);
      int delay = round % (MaxAckToTick + 1);
      int received = env.mac_rx.history.size();
      env.wait_cycles(300);
      env.peer.send_ack(peer);
      while (env.mac_rx.history.size() == received) env.wait_cycles(1);
      env.wait_cycles(delay);
      send_tick(make_tick(Instr, 64'(round)));
      for (
          int cycle = 0;
          cycle < 3000 && count_events(
              mz_pkg::EVT_FIRED
          ) + count_events(
              mz_pkg::EVT_REFUSED
          ) < outcomes_before + 2;
          cycle++
      )
      env.wait_cycles(1);
      kills = refusals_of(0, mz_pkg::RSN_KILL) + refusals_of(1, mz_pkg::RSN_KILL);
      progress($sformatf(
               "round %0d, tick %0d cycles after the ACK: %0d FIRED, %0d REFUSED, %0d KILL",
               round,
               delay,
               count_events(
                   mz_pkg::EVT_FIRED
               ),
               count_events(
                   mz_pkg::EVT_REFUSED
               ),
               kills
               ));
    end
    check(kills == 0, $sformatf("no fire refused KILL with the kill switch clear, saw %0d", kills));
    peer.ack_suspended = 1'b0;
    env.peer.send_ack(peer);
    drain();
    check_capture();
  endtask
endclass
