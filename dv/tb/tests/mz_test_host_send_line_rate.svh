// Plain host sends at line rate across sessions

class mz_test_host_send_line_rate extends mz_tcp_test;
  localparam int Sessions = 16;
  localparam int Messages = 240;
  localparam int Bytes = 1024;
  // Messages a session may have open, below the queue depth of four
  localparam int PerSession = 3;

  int issued;
  int started;
  int idle_cycles;
  bit measuring;
  bit finished;

  function new(mz_tb_env env);
    super.new(env, "host_send_line_rate");
    watchdog_cycles = 400000;
  endfunction

  // Count cycles in which the MAC takes a beat and the engine offers none while a send waits
  task monitor();
    bit in_frame = 1'b0;
    while (!finished) begin
      env.wait_cycles(1);
      if (env.mac_tx.vif.tvalid && env.mac_tx.vif.tready) begin
        if (!in_frame) started++;
        in_frame = !env.mac_tx.vif.tlast;
      end else if (measuring && !in_frame && env.mac_tx.vif.tready && !env.mac_tx.vif.tvalid &&
                   issued > started)
        idle_cycles++;
    end
  endtask

  task body();
    int open_count[Sessions];
    logic [15:0] tags[$];
    int owner[$];
    for (int sid = 0; sid < Sessions; sid++) begin
      mz_session_cfg cfg = new(sid);
      cfg.mss = 1460;
      open_session(cfg);
      write_buffer(Bytes * sid, pattern(Bytes, sid));
      open_count[sid] = 0;
    end
    issued = 0;
    started = 0;
    idle_cycles = 0;
    measuring = 1'b0;
    finished = 1'b0;
    fork
      monitor();
    join_none

    // Keep every session's queue fed, round robin
    progress($sformatf("%0d messages of %0d bytes on %0d sessions", Messages, Bytes, Sessions));
    for (int i = 0; i < Messages; i++) begin
      int sid = i % Sessions;
      logic [15:0] tag;
      while (open_count[sid] >= PerSession) begin
        env.wait_cycles(1);
        for (int j = 0; j < tags.size(); j++) begin
          if (done_of(tags[j]) != null) begin
            open_count[owner[j]]--;
            tags.delete(j);
            owner.delete(j);
            j--;
          end
        end
      end
      host_send(sid, Bytes * sid, Bytes, 1'b0, tag);
      tags.push_back(tag);
      owner.push_back(sid);
      open_count[sid]++;
      issued++;
      if (issued == 2 * Sessions) measuring = 1'b1;
      if (i % 40 == 39) progress($sformatf("%0d messages issued, %0d started", issued, started));
    end
    while (started < issued) env.wait_cycles(1);
    measuring = 1'b0;
    progress($sformatf(
             "%0d frames started, %0d idle cycles while sends waited", started, idle_cycles));
    $display("FIGURE host_send_idle_cycles %0d cycles limit 0", idle_cycles);
    check(idle_cycles == 0, $sformatf("%0d idle cycles caused by the engine", idle_cycles));
    for (int i = 0; i < 5000 && tags.size() > 0; i++) begin
      env.wait_cycles(1);
      for (int j = 0; j < tags.size(); j++) begin
        if (done_of(tags[j]) != null) begin
          tags.delete(j);
          j--;
        end
      end
    end
    check(tags.size() == 0, $sformatf("%0d sends never completed", tags.size()));
    finished = 1'b1;
    drain();
    check_capture();
  endtask
endclass
