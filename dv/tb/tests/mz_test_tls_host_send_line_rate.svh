// TLS host sends at line rate across every session

class mz_test_tls_host_send_line_rate extends mz_tls_send_test;
  localparam int Sessions = mz_pkg::CfgSessions;
  localparam int Bytes = 1024;
  localparam int Record = Bytes + 22;
  // Messages a session may have open, below the queue depth of four, and in all. The total
  // keeps the port busy while leaving each session idle now and then, so fires can find one.
  localparam int PerSession = 3;
  localparam int InFlight = 32;
  localparam int Warmup = 2 * Sessions;
  localparam int Measured = 256;
  localparam int Messages = Warmup + Measured;
  localparam int FireSessions = 8;
  localparam int FireBody = 200;
  localparam int TickGap = 500;
  // A fire is in time for the frame ahead when its tick's last beat was accepted at least
  // the tick-to-wire limit of 12 cycles before the cycle after that frame's last beat
  localparam int FireLead = 12;

  bit with_fires;
  int issued;
  int host_frames;
  int idle_cycles;
  int idle_before_fire;
  int idle_timely;
  int idle_late;
  int fires_timely;
  int fires_late;
  longint fire_tick_cycle;
  int fires_sent;
  longint measure_start;
  longint measure_end;
  longint wire_bytes;
  bit measuring;
  bit issuing;
  bit finished;
  int open_count[Sessions];
  bit reserved[Sessions];
  logic [15:0] tags[$];
  int owner[$];

  function new(mz_tb_env env);
    string mode;
    super.new(env, "tls_host_send_line_rate");
    watchdog_cycles = 2000000;
    with_fires = $value$plusargs("MODE=%s", mode) && mode == "fires";
  endfunction

  // Count idle port cycles while a host record waits, and sort frames by TCP payload
  task monitor();
    virtual mz_tb_axis_tx_if vif = env.mac_tx.vif;
    bit in_frame = 1'b0;
    int beat = 0;
    int bytes = 0;
    int total_length = 0;
    int gap = 0;
    longint last_end = 0;
    longint prev_end = 0;
    while (!finished) begin
      env.wait_cycles(1);
      if (vif.tvalid && vif.tready) begin
        if (beat == 0) prev_end = last_end;
        // Take the IPv4 total length from bytes 16 and 17
        if (beat == 2) total_length = {vif.tdata[7:0], vif.tdata[15:8]};
        beat++;
        bytes += $countones(vif.tkeep);
        if (vif.tlast) begin
          if (total_length - 40 == Record) host_frames++;
          else if (total_length - 40 == FireBody + 22) begin
            // Sort the fire by the lead of its tick over the end of the frame ahead
            bit timely = (prev_end + 1 - fire_tick_cycle >= FireLead);
            if (measuring && timely) fires_timely++;
            else if (measuring) fires_late++;
            if (gap > 0) begin
              idle_before_fire += gap;
              if (timely) idle_timely += gap;
              else idle_late += gap;
            end
          end
          if (measuring) wire_bytes += bytes + 20;
          last_end = mz_now();
          in_frame = 1'b0;
          beat = 0;
          bytes = 0;
          gap = 0;
        end else in_frame = 1'b1;
      end else if (measuring && !in_frame && vif.tready && !vif.tvalid && issued > host_frames) begin
        idle_cycles++;
        gap++;
      end
    end
  endtask

  // Free the queue places of completed sends
  function void reap();
    for (int j = 0; j < tags.size(); j++) begin
      if (done_of(tags[j]) != null) begin
        open_count[owner[j]]--;
        tags.delete(j);
        owner.delete(j);
        j--;
      end
    end
  endfunction

  // Fire now and then on a session with no send open, holding its host sends back meanwhile
  // so that the fire and the messages of that session never race for its numbers
  task fire_source();
    while (issuing) begin
      int k = -1;
      int sid = 0;
      mz_event outcome;
      for (int j = 0; j < FireSessions && k < 0; j++) begin
        sid = j * (Sessions / FireSessions);
        if (open_count[sid] == 0) k = j;
      end
      if (k < 0) begin
        env.wait_cycles(1);
        reap();
        continue;
      end
      reserved[sid] = 1'b1;
      begin
        mz_tick hit = make_tick(32'h00c70000 + 32'(k), 64'd1);
        longint start = mz_now();
        send_tick(hit);
        fire_tick_cycle = hit.last_beat_cycle;
        wait_outcome(2000 + k, start, outcome, 5000);
      end
      reserved[sid] = 1'b0;
      if (outcome == null) break;
      fires_sent++;
      env.wait_cycles(TickGap);
    end
  endtask

  task body();
    int cursor = 0;
    bit ok;

    // Every session TLS, keys as generated
    for (int sid = 0; sid < Sessions; sid++) begin
      mz_session_cfg cfg = new(sid);
      cfg.mss = 1460;
      open_tls(cfg, sid, 0);
      open_count[sid] = 0;
      reserved[sid]   = 1'b0;
    end
    progress($sformatf("%0d TLS sessions installed", Sessions));
    if (with_fires) begin
      for (int k = 0; k < FireSessions; k++) begin
        load_order(100 + k, k * (Sessions / FireSessions), FireBody);
        arm_ok(2000 + k, 100 + k, 32'h00c70000 + 32'(k), 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1,
               mz_pkg::COND_ANY);
      end
    end
    for (int sid = 0; sid < Sessions; sid++) write_buffer(Bytes * sid, pattern(Bytes, sid));
    issued = 0;
    host_frames = 0;
    idle_cycles = 0;
    idle_before_fire = 0;
    idle_timely = 0;
    idle_late = 0;
    fires_timely = 0;
    fires_late = 0;
    fire_tick_cycle = 0;
    fires_sent = 0;
    wire_bytes = 0;
    measuring = 1'b0;
    issuing = 1'b1;
    finished = 1'b0;
    fork
      monitor();
    join_none

    // Stop at once if a first record does not go
    progress($sformatf(
             "%0d records of %0d bytes on %0d sessions%s",
             Messages,
             Bytes,
             Sessions,
             with_fires ? ", with fires" : ""
             ));
    for (int i = 0; i < Messages; i++) begin
      int sid = -1;
      logic [15:0] tag;
      while (sid < 0) begin
        reap();
        for (int k = 0; k < Sessions && sid < 0 && tags.size() < InFlight; k++) begin
          int candidate = (cursor + k) % Sessions;
          if (!reserved[candidate] && open_count[candidate] < PerSession) sid = candidate;
        end
        if (sid < 0) env.wait_cycles(1);
      end
      cursor = sid + 1;
      // Count the send as open before its command goes, which takes cycles
      open_count[sid]++;
      host_send(sid, Bytes * sid, Bytes, 1'b0, tag);
      tags.push_back(tag);
      owner.push_back(sid);
      issued++;
      if (issued == 1) begin
        send_done(tag, "first TLS HOST_SEND", ok);
        if (!ok) begin
          issuing  = 1'b0;
          finished = 1'b1;
          return;
        end
        if (with_fires)
          fork
            fire_source();
          join_none
      end
      if (issued == Warmup) begin
        measuring = 1'b1;
        measure_start = mz_now();
      end
      if (i % 64 == 63)
        progress($sformatf(
                 "%0d records issued, %0d left whole, %0d fires", issued, host_frames, fires_sent));
    end
    issuing = 1'b0;
    for (int i = 0; i < 100000 && host_frames < issued; i++) env.wait_cycles(1);
    measuring   = 1'b0;
    measure_end = mz_now();
    check(host_frames == issued, $sformatf("%0d of %0d records left", host_frames, issued));
    if (host_frames == issued) begin
      real rate = real'(wire_bytes) * 8.0 / (real'(measure_end - measure_start) * 1.739);
      progress($sformatf(
               "%0d records measured over %0d cycles at %.2f Gb/s, %0d idle cycles while records waited, %0d of them before a fire frame, %0d fires",
               Measured,
               measure_end - measure_start,
               rate,
               idle_cycles,
               idle_before_fire,
               fires_sent
               ));
      if (with_fires) begin
        progress($sformatf(
                 "%0d fires in time for the frame ahead with %0d idle cycles before them, %0d fires later than %0d cycles before its end with %0d",
                 fires_timely,
                 idle_timely,
                 fires_late,
                 FireLead,
                 idle_late
                 ));
        // The idle cycles before a late fire are not limited here, because they follow from
        // the tick-to-wire latency, which top_tls_tick_to_wire measures
        $display("FIGURE tls_host_send_idle_cycles_before_timely_fires %0d cycles limit 0",
                 idle_timely);
        $display("FIGURE tls_host_send_idle_cycles_other %0d cycles limit 0",
                 idle_cycles - idle_late - idle_timely);
      end else begin
        $display("FIGURE tls_host_send_idle_cycles %0d cycles limit 0", idle_cycles);
      end
    end
    if (with_fires) begin
      check(idle_timely == 0, $sformatf(
            "%0d idle cycles before fires that arrived in time", idle_timely));
      check(idle_cycles - idle_late == 0, $sformatf(
            "%0d idle cycles caused by the engine", idle_cycles - idle_late));
      check(fires_timely > 0, "fires in time for a frame ahead");
    end else begin
      check(idle_cycles == 0, $sformatf("%0d idle cycles caused by the engine", idle_cycles));
    end
    if (with_fires) check(fires_sent >= 20, $sformatf("fires during the records, %0d", fires_sent));
    for (int i = 0; i < 10000 && tags.size() > 0; i++) begin
      env.wait_cycles(1);
      reap();
    end
    check(tags.size() == 0, $sformatf("%0d sends never completed", tags.size()));
    finished = 1'b1;
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
