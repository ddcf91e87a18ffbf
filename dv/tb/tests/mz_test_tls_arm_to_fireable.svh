// ARM to fireable on an idle TLS session

class mz_test_tls_arm_to_fireable extends mz_top_test;
  // The specification's bound from an ARM's completion to a template fireable on both records
  localparam int Bound = 130;
  localparam int Early = 20;
  localparam int Late = 400;

  longint worst_at_bound;
  longint worst_after_bound;
  longint worst_gap;
  int case_number;

  function new(mz_tb_env env);
    super.new(env, "tls_arm_to_fireable");
    watchdog_cycles = 300000;
    worst_at_bound = -1;
    worst_after_bound = -1;
    worst_gap = -1;
    case_number = 0;
  endfunction

  // Whole fire frame of a trigger, or null
  function mz_frame frame_of(int trg);
    foreach (env.scoreboard.fire_frames[i])
    if (env.scoreboard.fire_triggers[i] == trg) return env.scoreboard.fire_frames[i];
    return null;
  endfunction

  // Arm a fresh template twice and tick a chosen number of cycles after the first completion
  task arm_and_tick(int tmpl, int offset, string label);
    logic [31:0] instr = 32'h00a70000 + 32'(case_number);
    int trg = 600 + 2 * case_number;
    mz_tick hit = make_tick(instr, 64'd1);
    logic [15:0] tags[2];
    mz_event done[2];
    longint since_done;
    mz_frame first;
    mz_frame second;
    case_number++;

    // Both triggers use one template, so the tick needs it on two records
    arm(trg, tmpl, instr, 1'b1, mz_pkg::COND_ANY, 64'd0, 1, mz_pkg::SPEC_HEADER, tags[0]);
    arm(trg + 1, tmpl, instr, 1'b1, mz_pkg::COND_ANY, 64'd0, 1, mz_pkg::SPEC_HEADER, tags[1]);
    wait_done(tags[0], done[0]);
    wait_done(tags[1], done[1]);
    if (done[0] == null || done[1] == null) begin
      check(1'b0, $sformatf("%s: both ARMs completed", label));
      return;
    end
    check(done[0].beats[0][47:40] == mz_pkg::ST_OK && done[1].beats[0][47:40] == mz_pkg::ST_OK,
          $sformatf("%s: both ARMs completed with OK", label));

    // Drive the tick so that its last beat lands at the offset
    while (mz_now() < done[0].cycle + offset - 2 || mz_now() < done[1].cycle) env.wait_cycles(1);
    send_tick(hit);
    since_done = hit.last_beat_cycle - done[0].cycle;
    env.wait_cycles(Bound + 600);

    check(fires_of(trg) == 1 && fires_of(trg + 1) == 1, $sformatf("%s: both hits fired", label));
    first  = frame_of(trg);
    second = frame_of(trg + 1);
    if (first == null || second == null) begin
      check(1'b0, $sformatf("%s: both fire frames whole on the wire", label));
      return;
    end

    // A hit at or after the bound starts like any other fire
    begin
      longint latency = first.first_valid_cycle - hit.last_beat_cycle;
      longint gap = second.first_valid_cycle - first.last_beat_cycle;
      progress($sformatf(
               "%s: tick %0d cycles after the ARM completion, tick to wire %0d, second frame %0d cycles after the first",
               label,
               since_done,
               latency,
               gap
               ));
      if (offset >= Bound) begin
        check(since_done >= Bound, $sformatf("%s: tick at or after the bound", label));
        check(latency <= 12, $sformatf("%s: tick to wire %0d cycles against 12", label, latency));
        if (offset == Bound && latency > worst_at_bound) worst_at_bound = latency;
        if (offset > Bound && latency > worst_after_bound) worst_after_bound = latency;
      end else begin
        // The specification bounds only the wait of an early hit (STALE), so report its start
        progress($sformatf(
                 "%s: early hit started %0d cycles after the ARM completion",
                 label,
                 first.first_valid_cycle - done[0].cycle
                 ));
      end
      check(gap <= 3, $sformatf("%s: second frame %0d cycles after the first", label, gap));
      if (gap > worst_gap) worst_gap = gap;
    end
  endtask

  task body();
    mz_session_cfg sessions[2];
    for (int i = 0; i < 2; i++) begin
      sessions[i] = new(8 + i);
      sessions[i].ts_on = 1'b1;
      sessions[i].vlan_on = (i == 1);
      sessions[i].rec_seq = 64'd3;
      tls_session(sessions[i], 4 + i);
      open_session(sessions[i]);
      for (int k = 0; k < 3; k++) load_order(16 * (8 + i) + k, 8 + i, 256);
    end
    env.wait_cycles(2000);

    // Early, at and after the bound, each on a template not armed before
    for (int i = 0; i < 2; i++) begin
      int sid = 8 + i;
      string key = (i == 0) ? "aes128" : "aes256";
      arm_and_tick(16 * sid + 0, Early, $sformatf("%s, hit %0d cycles after", key, Early));
      env.wait_cycles(2000);
      arm_and_tick(16 * sid + 1, Bound, $sformatf("%s, hit at the bound", key));
      env.wait_cycles(2000);
      arm_and_tick(16 * sid + 2, Late, $sformatf("%s, hit %0d cycles after", key, Late));
      env.wait_cycles(2000);
    end

    // Report only measured figures
    if (worst_at_bound >= 0)
      $display("FIGURE tls_arm_to_fireable_at_bound_cycles %0d cycles limit 12", worst_at_bound);
    if (worst_after_bound >= 0)
      $display(
          "FIGURE tls_arm_to_fireable_after_bound_cycles %0d cycles limit 12", worst_after_bound
      );
    if (worst_gap >= 0)
      $display("FIGURE tls_arm_to_fireable_second_gap_cycles %0d cycles limit 3", worst_gap);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
