// TLS precompute under back-to-back fires

class mz_test_tls_precompute_load extends mz_top_test;
  localparam int Sessions = 64;
  localparam int TemplatesPerSession = 8;
  localparam int Groups = Sessions / 2;
  localparam int FiresPerGroup = 6;
  localparam int FirstFireTrigger = 2000;
  // The specification gives no limit of its own for a rebuild under load, so the re-arm
  // limit after a host send applies
  localparam int Limit = 160;

  logic [31:0] group_instrs[Groups];

  function new(mz_tb_env env);
    super.new(env, "tls_precompute_load");
    watchdog_cycles = 1500000;
  endfunction

  // Give each group two buckets of its own with a way for every fire. Instruments
  // 0x00e10000 to 0x00e1001f share eight bank 1 buckets, so their triggers fill the CAM
  // and the last eight ARMs fail with TABLE_FULL. The holders sit in nearly every bank 0
  // bucket, so one of them may share the group's bucket.
  function void pick_instruments();
    logic [31:0] candidate = 32'h00e10000;
    foreach (group_instrs[group]) begin
      bit taken;
      do begin
        candidate++;
        taken = env.model.used_ways(0, env.model.bucket_of(0, candidate)) + env.model.used_ways(
            1, env.model.bucket_of(1, candidate)) > 2 * mz_pkg::CfgWays - FiresPerGroup;
        for (int j = 0; j < group; j++)
        if (env.model.bucket_of(
                0, candidate
            ) == env.model.bucket_of(
                0, group_instrs[j]
            ) || env.model.bucket_of(
                1, candidate
            ) == env.model.bucket_of(
                1, group_instrs[j]
            ))
          taken = 1'b1;
      end while (taken);
      group_instrs[group] = candidate;
    end
  endfunction

  function mz_frame frame_of(int trg);
    foreach (env.scoreboard.fire_frames[i])
    if (env.scoreboard.fire_triggers[i] == trg) return env.scoreboard.fire_frames[i];
    return null;
  endfunction

  function int fire_outcomes();
    return count_events(mz_pkg::EVT_FIRED) + count_events(mz_pkg::EVT_REFUSED);
  endfunction

  // Arm triggers in one burst of commands and wait for every completion
  task arm_burst(int ids[$], int tmpls[$], logic [31:0] instrs[$]);
    logic [127:0] burst[$];
    logic [15:0] strobes[$];
    logic [1:0] resp;
    logic [15:0] tags[$];
    int done_before = count_events(mz_pkg::EVT_DONE);
    foreach (ids[i]) begin
      mz_pkg::cmd_arm_w1_t w1 = '0;
      logic [127:0] words[$];
      logic [15:0] tag = env.host.take_tag();
      tags.push_back(tag);
      words = {
        arm_word0(
            mz_pkg::OP_ARM,
            ids[i],
            tmpls[i],
            instrs[i],
            1'b1,
            mz_pkg::COND_ANY,
            1,
            mz_pkg::SPEC_HEADER,
            tag
        ),
        w1
      };
      env.model.command(words);
      burst.push_back(words[0]);
      burst.push_back(words[1]);
      strobes.push_back(16'hffff);
      strobes.push_back(16'hffff);
      if (burst.size() == 128 || i == ids.size() - 1) begin
        env.host.write_window(20'h00000, burst, strobes, resp);
        check(resp == 2'b00, "command burst accepted");
        burst.delete();
        strobes.delete();
      end
    end
    wait_events(mz_pkg::EVT_DONE, done_before + ids.size(), 40 * ids.size() + 5000);
    foreach (tags[i]) expect_ok(tags[i], $sformatf("ARM of trigger %0d", ids[i]));
    env.scoreboard.flush();
  endtask

  // Load the templates of eight sessions at once, each body at its own buffer offset
  task load_sessions(int first_sid);
    logic [15:0] tags[$];
    int ids[$];
    int tmpls[$];
    logic [31:0] instrs[$];
    for (int sid = first_sid; sid < first_sid + 8; sid++) begin
      for (int j = 0; j < TemplatesPerSession; j++) begin
        int tmpl = TemplatesPerSession * sid + j;
        mz_patch_cfg patches[$];
        logic [15:0] tag;
        order_patches(256, patches);
        template_load(tmpl, sid, order_body(256, sid), patches, 256 * (tmpl % 64), tag);
        tags.push_back(tag);
        // A holder trigger on an instrument never ticked keeps the template armed
        ids.push_back(tmpl);
        tmpls.push_back(tmpl);
        instrs.push_back(32'h00e00000 + 32'(tmpl));
      end
    end
    foreach (tags[i]) expect_ok(tags[i], $sformatf("TMPL_LOAD of template %0d", tmpls[i]));
    arm_burst(ids, tmpls, instrs);
  endtask

  task body();
    int ids[$];
    int tmpls[$];
    logic [31:0] instrs[$];
    longint worst = -1;
    longint worst_gap = -1;

    // Take every beat at once, so fires leave at the engine's own rate
    env.mac_tx.pace_enable = 1'b0;

    // Sessions of both key sizes, with and without tag and timestamps
    progress($sformatf("installing %0d TLS sessions", Sessions));
    for (int sid = 0; sid < Sessions; sid++) begin
      mz_session_cfg cfg = new(sid);
      cfg.vlan_on = (sid % 4 >= 2);
      cfg.ts_on   = (sid % 8 < 4);
      cfg.rec_seq = 64'(sid % 16);
      tls_session(cfg, sid);
      open_session(cfg);
      if (sid % 16 == 15) progress($sformatf("sessions up to %0d installed", sid));
    end
    progress($sformatf(
             "loading and arming %0d templates of 256 bytes", Sessions * TemplatesPerSession));
    for (int sid = 0; sid < Sessions; sid += 8) begin
      load_sessions(sid);
      progress($sformatf("templates of sessions up to %0d armed", sid + 7));
    end

    // Fires of sessions A and B of a group in the order A B A B A B, so each session's
    // third fire needs the record that its first fire's commit released
    pick_instruments();
    for (int group = 0; group < Groups; group++) begin
      for (int i = 0; i < FiresPerGroup; i++) begin
        int sid = 2 * group + i % 2;
        ids.push_back(FirstFireTrigger + FiresPerGroup * group + i);
        tmpls.push_back(TemplatesPerSession * sid + (group + i / 2) % TemplatesPerSession);
        instrs.push_back(group_instrs[group]);
      end
    end
    arm_burst(ids, tmpls, instrs);
    progress("waiting for the first builds of every template");
    env.wait_cycles(15000);

    // One tick a group, sent once five fires of the group ahead are reported, so at most seven
    // fires wait in the queue of eight
    progress("back-to-back fires on every session");
    for (int group = 0; group < Groups; group++) begin
      mz_tick hit = make_tick(group_instrs[group], 64'd1);
      int reported = FiresPerGroup * group + FiresPerGroup - 1;
      send_tick(hit);
      for (int i = 0; i < 5000 && fire_outcomes() < reported; i++) env.wait_cycles(1);
    end
    wait_events(mz_pkg::EVT_FIRED, Groups * FiresPerGroup, 20000);
    env.wait_cycles(200);

    // Rebuild figure from each session's first to third fire, gaps between all fires
    for (int group = 0; group < Groups; group++) begin
      mz_frame frames[FiresPerGroup];
      bit whole = 1'b1;
      for (int i = 0; i < FiresPerGroup; i++) begin
        frames[i] = frame_of(FirstFireTrigger + FiresPerGroup * group + i);
        if (frames[i] == null) whole = 1'b0;
      end
      check(whole, $sformatf("group %0d: six whole fire frames", group));
      if (!whole) continue;
      for (int i = 1; i < FiresPerGroup; i++) begin
        longint gap = frames[i].first_valid_cycle - frames[i-1].last_beat_cycle;
        if (gap > worst_gap) worst_gap = gap;
        check(gap <= 3, $sformatf(
              "group %0d: fire %0d started %0d cycles after the one ahead", group, i, gap));
      end
      for (int i = 0; i < 2; i++) begin
        longint rebuild = frames[i+4].first_valid_cycle - frames[i].last_beat_cycle;
        if (rebuild > worst) worst = rebuild;
        check(rebuild <= Limit, $sformatf(
              "session %0d: fire on the record two ahead started %0d cycles after the commit",
              2 * group + i,
              rebuild
              ));
      end
      if (group % 8 == 7)
        progress($sformatf("groups up to %0d: slowest rebuild so far %0d cycles", group, worst));
    end

    // Report only measured figures
    if (worst >= 0)
      $display("FIGURE tls_precompute_load_rebuild_cycles %0d cycles limit %0d", worst, Limit);
    if (worst_gap >= 0)
      $display("FIGURE tls_precompute_load_gap_cycles %0d cycles limit 3", worst_gap);
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
