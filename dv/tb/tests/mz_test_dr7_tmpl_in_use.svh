// TMPL_LOAD behind a reserved fire

class mz_test_dr7_tmpl_in_use extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dr7_tmpl_in_use");
    watchdog_cycles = 300000;
  endfunction

  task body();
    mz_session_cfg cfg = new(7);
    mz_patch_cfg patches[$];
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
    cfg.mss = 1448;
    cfg.peer_wnd = 16'd1000;
    open_session(cfg);
    load_order(100, 7, 200);
    arm_ok(700, 100, 32'h00d70000, 64'd0, 5, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    write_reg(12'h048, 32'd100000);

    // The MAC holds tready low, so the fire's frame cannot leave. A started host message
    // cannot hold the fire here, because its HOST_SEND would hold the DISARM and TMPL_LOAD
    // behind it in the command queue until the message completes.
    progress("MAC held, tick");
    env.mac_tx.stall_percent = 100;
    send_tick(make_tick(32'h00d70000, 64'd1));
    env.wait_cycles(20);

    progress("DISARM and TMPL_LOAD while the fire waits");
    disarm(700, tag);
    done_status(tag, status, detail);
    check(status == 8'h00 && detail[1:0] == 2'd1 && detail[15:8] == 8'd1, $sformatf(
          "DISARM LOST with one fire outstanding, saw status 0x%02x outcome %0d count %0d",
          status,
          detail[1:0],
          detail[15:8]
          ));
    order_patches(200, patches);
    template_load(100, 7, order_body(200, 99), patches, 1024, tag);
    done_status(tag, status, detail);
    check(status == 8'h0a, $sformatf("TMPL_LOAD refused with TMPL_IN_USE, saw 0x%02x", status));
    check(fires_of(700) == 0, "the fire still waits");

    // The fire leaves with the old template once the MAC takes beats again
    progress("MAC released");
    env.mac_tx.stall_percent = 0;
    wait_events(mz_pkg::EVT_FIRED, 1, 20000);
    template_load(100, 7, order_body(200, 99), patches, 1024, tag);
    expect_ok(tag, "TMPL_LOAD after the fire was reported");
    drain();
    check_capture();
  endtask
endclass
