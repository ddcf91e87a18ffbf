// TLS installs, handback and reinstall in another mode

class mz_test_tls_install extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "tls_install");
    watchdog_cycles = 400000;
  endfunction

  // Install and check the generation in the completion
  task install_gen(mz_session_cfg cfg, int generation);
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
    longint start = mz_now();
    install(cfg, tag);
    done_status(tag, status, detail);
    check(status == 8'h00, $sformatf(
          "SESS_INSTALL of session %0d (%s): status 0x%02h", cfg.sid, cfg.mode.name(), status));
    check(detail[3:0] == 4'(generation), $sformatf(
          "SESS_INSTALL of session %0d: generation %0d, expected %0d",
          cfg.sid,
          detail[3:0],
          generation
          ));
    progress($sformatf(
             "session %0d installed as %s in %0d cycles", cfg.sid, cfg.mode.name(), mz_now() - start
             ));
  endtask

  // One fire of a fresh trigger, checked by the scoreboard and the record checkers
  task fire_once(int trg, int tmpl, logic [31:0] instr, string what);
    int fired_before = count_events(mz_pkg::EVT_FIRED);
    arm_ok(trg, tmpl, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    progress(what);
    send_tick(make_tick(instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, fired_before + 1, 20000);
  endtask

  task close(int sid);
    logic [15:0] tag;
    int handbacks_before = count_events(mz_pkg::EVT_HANDBACK);
    handback(sid, tag);
    expect_ok(tag, $sformatf("SESS_HANDBACK of session %0d", sid));
    check(count_events(mz_pkg::EVT_HANDBACK) == handbacks_before + 1, $sformatf(
          "HANDBACK event of session %0d", sid));
  endtask

  task body();
    mz_session_cfg aes128 = new(30);
    mz_session_cfg aes256 = new(31);
    mz_session_cfg plain = new(32);

    // First connections: AES-128, AES-256 with 802.1Q, plain with timestamps
    aes128.rec_seq = 3;
    aes128.ts_on   = 1'b1;
    tls_session(aes128, 0);
    install_gen(aes128, 1);
    aes256.rec_seq = 0;
    aes256.vlan_on = 1'b1;
    tls_session(aes256, 1);
    install_gen(aes256, 1);
    plain.ts_on = 1'b1;
    install_gen(plain, 1);
    for (int sid = 30; sid < 33; sid++) load_order(2 * sid, sid, 100 + 40 * (sid - 30));
    fire_once(3000, 60, 32'h00a30000, "AES-128 fire");
    fire_once(3001, 62, 32'h00a30001, "AES-256 fire");
    fire_once(3002, 64, 32'h00a30002, "plain fire");
    env.wait_cycles(500);

    // Hand every session back, then reinstall each in another mode on a new
    // connection, so that no keystream, slot or template part of the old key
    // may be used
    for (int sid = 30; sid < 33; sid++) close(sid);
    aes128 = new(30);
    aes128.local_port = 16'd41230;
    aes128.snd_nxt = 32'h7000_0000;
    aes128.rec_seq = 11;
    tls_session(aes128, 3);
    install_gen(aes128, 2);
    aes256 = new(31);
    aes256.local_port = 16'd41231;
    aes256.snd_nxt = 32'h7100_0000;
    install_gen(aes256, 2);
    plain = new(32);
    plain.local_port = 16'd41232;
    plain.snd_nxt = 32'h7200_0000;
    plain.rec_seq = 1;
    tls_session(plain, 2);
    install_gen(plain, 2);
    fire_once(3010, 60, 32'h00a30010, "AES-256 fire after reinstall");
    fire_once(3011, 62, 32'h00a30011, "plain fire after reinstall");
    fire_once(3012, 64, 32'h00a30012, "AES-128 fire after reinstall");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
