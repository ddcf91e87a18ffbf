// First access after reset

class mz_test_first_access extends mz_top_test;
  int early_transfers;
  bit watching;

  function new(mz_tb_env env);
    super.new(env, "first_access");
  endfunction

  // Count handshakes and valid outputs while the engine initializes
  task watch();
    forever begin
      @(posedge env.ctl.clk);
      if (!watching) continue;
      if ((env.host.lite.awvalid && env.host.lite.awready) ||
          (env.host.lite.wvalid && env.host.lite.wready) ||
          (env.host.win.awvalid && env.host.win.awready) ||
          (env.host.win.wvalid && env.host.win.wready) ||
          (env.host.win.arvalid && env.host.win.arready) ||
          (env.feed.vif.tvalid && env.feed.vif.tready) || env.host.evt.tvalid ||
          env.mac_tx.vif.tvalid || env.ddr.vif.awvalid || env.ddr.vif.arvalid || env.ddr.vif.wvalid)
        early_transfers++;
    end
  endtask

  function mz_bytes_t stray_frame(int seed);
    mz_bytes_t frame;
    for (int i = 0; i < 60; i++) frame.push_back(8'(i + seed));
    frame[12] = 8'h88;
    frame[13] = 8'hb5;
    return frame;
  endfunction

  task body();
    logic [31:0] value;
    logic [31:0] status;
    logic [1:0] resp;
    logic [1:0] status_resp;
    longint ready_cycle;
    mz_tick item = make_tick(32'h00000001, 64'd1);
    mz_pkg::cmd_head_t nop = '0;
    logic [15:0] tag;

    // Reset again and hold requests on the ports from the cycle it falls
    early_transfers = 0;
    watching = 1'b0;
    fork
      watch();
    join_none
    env.ctl.rst <= 1'b1;
    env.wait_cycles(10);
    env.ctl.rst <= 1'b0;
    env.model.reset();
    env.scoreboard.reset();
    env.host.event_log.delete();
    watching = 1'b1;
    env.mac_rx.send(stray_frame(1), 1'b0, 1'b1);
    // The register port answers at once; the other ports wait for STATUS.ready
    env.host.read_reg(12'h000, value, resp);
    progress($sformatf("register port answered at cycle %0d", mz_now()));
    check(resp == 2'b00 && value == 32'h4d5a0100, $sformatf("ID reads 0x%08x", value));
    do begin
      env.host.read_reg(12'h00c, status, resp);
    end while (resp == 2'b00 && !status[0]);
    ready_cycle = mz_now();
    watching = 1'b0;
    progress($sformatf("STATUS.ready read at cycle %0d", ready_cycle));
    check(early_transfers == 0, $sformatf("%0d transfers before the ports opened", early_transfers
          ));

    // Offer on every port in the next cycle
    nop.opcode = mz_pkg::OP_NOP;
    nop.words = 8'd1;
    tag = env.host.take_tag();
    nop.tag = tag;
    env.model.command({nop});
    env.mac_rx.send(stray_frame(2));
    fork
      env.host.command({nop});
      env.host.read_reg(12'h00c, status, status_resp);
      env.feed.send(item);
      write_reg(12'h008, 32'h1);
    join
    check(status_resp == 2'b00 && status[0], "STATUS reads ready");
    expect_ok(tag, "NOP right after initialization");
    wait_events(mz_pkg::EVT_RX_RAW, 1, 2000);
    env.wait_cycles(200);
    check(count_events(mz_pkg::EVT_RX_RAW) == 1,
          "only the frame after initialization reaches the host");
    progress($sformatf(
             "tick taken %0d cycles after the port opened", item.last_beat_cycle - ready_cycle));
    drain();
  endtask
endclass
