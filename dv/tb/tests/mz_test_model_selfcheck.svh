// Reference model self-check

class mz_test_model_selfcheck extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "model_selfcheck");
  endfunction

  // Feed commands to the model alone
  function void model_command(logic [127:0] words[$]);
    env.model.command(words);
  endfunction

  // Leave the engine idle; the model's frames go to the capture as if sent
  task execute();
    int errors;
    progress("start, model only");
    body();
    env.close();
    errors = failures;
    progress($sformatf("%0d checks, %0d failed", checks, failures));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
  endtask

  task body();
    mz_patch_cfg patches[$];
    longint cycle = 0;
    env.model.reset();
    env.model.enable = 1'b1;
    for (int sid = 0; sid < 4; sid++) begin
      mz_session_cfg cfg = new(sid);
      mz_pkg::cmd_install_w0_t w0 = '0;
      logic [127:0] words[$];
      mz_pkg::cmd_tmpl_load_t load = '0;
      mz_pkg::cmd_arm_w1_t price = '0;
      cfg.vlan_on = sid[0];
      cfg.ts_on = sid[1];
      cfg.rec_seq = (sid == 3) ? 5 : 0;
      cfg.peer_wnd = 16'hffff;
      if (sid >= 2) tls_session(cfg, sid);

      // Install through the same word builder the tests use
      w0.opcode = mz_pkg::OP_SESS_INSTALL;
      w0.words = 8'd8;
      w0.sid = 6'(sid);
      w0.mode = cfg.mode;
      w0.vlan_en = cfg.vlan_on;
      w0.ts_en = cfg.ts_on;
      w0.vlan_tci = cfg.vlan_tci;
      w0.mss = 16'(cfg.mss);
      w0.peer_wscale = 4'(cfg.peer_wscale);
      // Build each word on its own; nested braces in a queue literal are read differently
      words.delete();
      words.push_back(w0);
      words.push_back({cfg.ts_recent, cfg.local_mac, cfg.peer_mac});
      words.push_back({cfg.snd_nxt, cfg.peer_port, cfg.local_port, cfg.peer_ip, cfg.local_ip});
      words.push_back({64'(cfg.rec_seq), cfg.rcv_wnd, cfg.peer_wnd, cfg.rcv_nxt});
      words.push_back(cfg.key[127:0]);
      words.push_back(cfg.key[255:128]);
      words.push_back({cfg.ts_offset, cfg.iv});
      words.push_back({48'h0, cfg.ip_id, cfg.tos, cfg.ttl, 8'(cfg.ring_log2), cfg.ring_base});
      model_command(words);

      // Template of every patch kind, armed and hit twice
      env.model.buffer_write(256 * sid, order_body(200 + sid, sid));
      order_patches(200 + sid, patches);
      load.opcode = mz_pkg::OP_TMPL_LOAD;
      load.tmpl = 9'(sid);
      load.sid = 6'(sid);
      load.len = 9'(200 + sid);
      load.npatch = 4'(patches.size());
      load.hbuf_offset = 16'(256 * sid);
      load.words = 8'd3;
      words = {load, 128'h0, 128'h0};
      foreach (patches[i]) begin
        mz_pkg::patch_desc_t desc = '0;
        desc.offset = 8'(patches[i].offset);
        desc.width = 5'(patches[i].width);
        desc.kind = patches[i].kind;
        desc.arg = 8'(patches[i].arg);
        words[1+i/4][i%4*32+:32] = desc;
      end
      model_command(words);
      price.price = 64'd0;
      model_command({
                    arm_word0(
                        mz_pkg::OP_ARM,
                        sid,
                        sid,
                        32'h00abc000 + 32'(sid),
                        1'b1,
                        mz_pkg::COND_ANY,
                        2,
                        mz_pkg::SPEC_HEADER,
                        16'(sid)
                    ),
                    price
                    });
      repeat (2) begin
        mz_tick item = make_tick(32'h00abc000 + 32'(sid), 64'd42);
        item.last_beat_cycle = mz_now();
        env.model.tick(item);
      end
    end

    // Every predicted frame to the capture
    check(env.model.frames.size() == 8, $sformatf(
          "8 frames predicted, saw %0d", env.model.frames.size()));
    foreach (env.model.frames[i]) begin
      env.pcap.write(env.model.frames[i].data, cycle);
      cycle += 100;
    end
    check_capture();
    check_records(1'b1);
  endtask
endclass
