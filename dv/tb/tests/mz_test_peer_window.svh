// Small peer window test

class mz_test_peer_window extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "peer_window");
  endfunction

  task body();
    mz_session_cfg cfg = new(5);
    mz_session_cfg plain = new(6);
    logic [31:0] seq_before;
    mz_frame cut;
    cfg.ts_on = 1'b1;
    cfg.peer_wscale = 0;
    cfg.peer_wnd = 16'd100;
    open_session(cfg);
    plain.vlan_on = 1'b1;
    plain.peer_wscale = 0;
    plain.peer_wnd = 16'd100;
    open_session(plain);
    load_order(7, 5, 200);
    load_order(8, 6, 200);
    arm_ok(60, 7, 32'h00777001, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(61, 8, 32'h00777002, 64'd0, 2, mz_pkg::SPEC_NONE, 1'b1, mz_pkg::COND_ANY);

    // Header speculation: the frame starts and aborts at the checksum beat
    seq_before = env.model.snd_nxt_of(5);
    progress("200-byte fire against a 100-byte window, spec=header");
    send_tick(make_tick(32'h00777001, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(60, 0) == 1, "REFUSED with PEER_WINDOW for trigger 60");
    check(fires_of(60) == 0, "no FIRED for trigger 60");
    check(env.mac_tx.aborted_frames == 1, $sformatf(
          "one aborted frame, saw %0d", env.mac_tx.aborted_frames));
    foreach (env.mac_tx.history[i]) if (env.mac_tx.history[i].aborted) cut = env.mac_tx.history[i];
    if (cut != null)
      check(cut.size() <= 56, $sformatf("abort after %0d bytes, limit 56", cut.size()));

    // No header speculation: nothing leaves
    progress("the same against spec=none");
    send_tick(make_tick(32'h00777002, 64'd1));
    env.wait_cycles(300);
    check(refusals_of(61, 0) == 1, "REFUSED with PEER_WINDOW for trigger 61");
    check(env.mac_tx.aborted_frames == 1, "spec=none never aborts");
    check(env.mac_tx.whole_frames == 0, "no frame left whole");

    // Open the window: the next fires use the numbers nothing advanced
    progress("window opened, fires again");
    env.peer.set_window(5, 4000);
    env.peer.set_window(6, 4000);
    env.wait_cycles(200);
    check(env.model.snd_nxt_of(5) == seq_before, "the refused fire advanced nothing");
    send_tick(make_tick(32'h00777001, 64'd1));
    send_tick(make_tick(32'h00777002, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, 2, 2000);
    drain();
    check_capture();
  endtask
endclass
