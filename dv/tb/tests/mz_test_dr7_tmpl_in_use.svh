// TMPL_LOAD behind a reserved fire

class mz_test_dr7_tmpl_in_use extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "dr7_tmpl_in_use");
    watchdog_cycles = 300000;
  endfunction

  task body();
    mz_session_cfg cfg = new(7);
    mz_bytes_t message;
    mz_patch_cfg patches[$];
    logic [15:0] send_tag;
    logic [15:0] tag;
    logic [7:0] status;
    logic [63:0] detail;
    cfg.mss = 1448;
    cfg.peer_wnd = 16'd1000;
    open_session(cfg);
    load_order(100, 7, 200);
    arm_ok(700, 100, 32'h00d70000, 64'd0, 5, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    write_reg(12'h048, 32'd100000);

    // An 8,000-byte message keeps the session busy for about 1,500 cycles and fits the first cwnd
    for (int i = 0; i < 8000; i++) message.push_back(8'(i * 7));
    write_buffer(8192, message);
    host_send(7, 8192, 8000, 1'b0, send_tag);
    for (int i = 0; i < 5000 && env.mac_tx.whole_frames == 0; i++) env.wait_cycles(1);
    progress("message started, tick");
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

    // The fire leaves with the old template after the message
    wait_events(mz_pkg::EVT_FIRED, 1, 20000);
    expect_ok(send_tag, "HOST_SEND");
    template_load(100, 7, order_body(200, 99), patches, 1024, tag);
    expect_ok(tag, "TMPL_LOAD after the fire was reported");
    drain();
    check_capture();
  endtask
endclass
