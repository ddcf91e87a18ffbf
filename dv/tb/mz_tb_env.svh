// Testbench environment

// Hands ticks and received frames to the model in the cycle they are taken
class mz_model_feed extends mz_tick_observer;
  mz_tb_env env;

  function new(mz_tb_env env);
    this.env = env;
  endfunction

  function void tick_accepted(mz_tick tick);
    if (env.model_ticks) begin
      env.model.tick(tick);
      env.scoreboard.flush();
    end
  endfunction
endclass

class mz_model_rx extends mz_frame_observer;
  mz_tb_env env;

  function new(mz_tb_env env);
    this.env = env;
  endfunction

  function void frame_sent(mz_frame frame);
    if (!frame.dropped && env.model_on) begin
      env.model.rx_frame(frame);
      env.scoreboard.flush();
    end
  endfunction
endclass

class mz_tb_env;
  virtual mz_tb_ctl_if ctl;
  mz_pcap_writer pcap;
  mz_mac_tx_sink mac_tx;
  mz_mac_rx_source mac_rx;
  mz_ddr_model ddr;
  mz_feed feed;
  mz_host host;
  mz_peer peer;
  mz_ref_model model;
  mz_scoreboard scoreboard;
  mz_keylog keylog;

  // Draws of the tests and bus models, all from the +SEED plusarg
  mz_prng prng;
  string run_name;
  // Ticks go to the model as they are accepted unless a test sequences them itself
  bit model_ticks;
  // A test that checks by the guide's rules alone turns the model and scoreboard off
  bit model_on;

  function new(virtual mz_tb_axil_if lite, virtual mz_tb_axi_host_if win, virtual mz_tb_evt_if evt,
               virtual mz_tb_tick_if tick, virtual mz_tb_axis_tx_if tx, virtual mz_tb_axis_rx_if rx,
               virtual mz_tb_axi_ddr_if ddr_vif, virtual mz_tb_ctl_if ctl);
    string base;
    string name;
    string mode;
    int seed;
    this.ctl = ctl;
    if (!$value$plusargs("TEST=%s", name)) name = "fire_basic";
    // A test's other form (+MODE) writes its own capture
    if ($value$plusargs("MODE=%s", mode)) name = {name, "_", mode};
    if (!$value$plusargs("OUT=%s", base)) begin
      void'($system("mkdir -p build/test/tb_top"));
      base = {"build/test/tb_top/", name};
    end
    run_name = base;
    model_ticks = 1'b1;
    model_on = 1'b1;
    pcap = new({base, ".pcap"}, 1739);
    keylog = new({base, ".keylog"});
    mac_tx = new(tx, pcap);
    mac_rx = new(rx, pcap);
    ddr = new(ddr_vif);
    feed = new(tick);
    host = new(lite, win, evt);
    peer = new(mac_rx);
    // Seed every bus model from the test's seed, each with its own stream
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    prng = new(longint'(seed) ^ 64'h7465_7374);
    mac_tx.prng = new(longint'(seed) ^ 64'h6d61_6374_7800);
    ddr.prng = new(longint'(seed) ^ 64'h6464_7200);
    host.prng = new(longint'(seed) ^ 64'h6576_7400);
    model = new(this);
    scoreboard = new(model);
    begin
      mz_model_feed tick_route = new(this);
      mz_model_rx   rx_route = new(this);
      feed.observer   = tick_route;
      mac_rx.observer = rx_route;
    end
    if ($test$plusargs("VERBOSE")) begin
      model.verbose = 1'b1;
      scoreboard.verbose = 1'b1;
      host.verbose = 1'b1;
      mac_tx.verbose = 1'b1;
      peer.verbose = 1'b1;
    end
  endfunction

  // PTP time the testbench drives in a given cycle
  function logic [79:0] ptp_at(longint cycle);
    return model.ptp_at(cycle);
  endfunction

  task drive_time();
    forever begin
      ctl.ptp_time <= ptp_at(mz_now() + 1);
      @(posedge ctl.clk);
    end
  endtask

  // Distribute every frame on the wire
  task route_tx();
    forever begin
      mz_frame frame;
      mac_tx.frames.get(frame);
      if (model_on) scoreboard.actual_frame(frame);
      peer.receive(frame);
    end
  endtask

  task route_events();
    forever begin
      mz_event item;
      host.events.get(item);
      if (model_on) scoreboard.actual_event(item);
    end
  endtask

  function void idle_inputs();
    host.idle();
    feed.idle();
    mac_rx.idle();
    ddr.drive_idle();
  endfunction

  task start();
    ctl.rst <= 1'b1;
    ctl.ptp_time <= ptp_at(0);
    idle_inputs();
    fork
      drive_time();
      mac_tx.run();
      mac_rx.run();
      ddr.run();
      feed.run();
      host.run_events();
      route_tx();
      route_events();
    join_none
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // Hold reset, then release it
  task apply_reset(int cycles = 16);
    ctl.rst <= 1'b1;
    wait_cycles(cycles);
    ctl.rst <= 1'b0;
    @(posedge ctl.clk);
    model.reset();
    scoreboard.reset();
    host.event_log.delete();
  endtask

  // Wait for the initialization sweep to finish
  task wait_ready(output bit ready, input int limit = 20000);
    logic [31:0] status;
    logic [1:0] resp;
    longint start = mz_now();
    ready = 1'b0;
    while (mz_now() - start < limit) begin
      host.read_reg(mz_pkg::REG_STATUS, status, resp);
      if (resp != 2'b00) begin
        $error("STATUS read answered 0x%0x", resp);
        return;
      end
      if (status[mz_pkg::StatusReady]) begin
        // Commands and ticks wait until the engine is enabled
        host.write_reg(mz_pkg::REG_CTRL, 32'h1 << mz_pkg::CtrlEnable);
        ready = 1'b1;
        return;
      end
      wait_cycles(4);
    end
    $error("engine not ready %0d cycles after reset", limit);
  endtask

  function void close();
    pcap.close();
    keylog.close();
  endfunction
endclass
