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

    check(env.model.frames.size() == 8, $sformatf(
          "8 frames predicted, saw %0d", env.model.frames.size()));
    emit(cycle);
    host_messages(cycle);
    check_capture();
    run_checker("check_tls.py", {env.run_name, ".pcap ", env.run_name, ".keylog --allow-partial"});
    run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endtask

  // Put every whole frame predicted so far on the capture, as the scoreboard would match it
  function void emit(ref longint cycle);
    while (env.model.frames.size() > 0) begin
      mz_expect_frame frame = env.model.frames.pop_front();
      if (frame.abort) continue;
      env.pcap.write(frame.data, cycle);
      env.model.frame_left(frame, frame.data.size() - frame.payload_offset);
      cycle += 100;
    end
  endfunction

  // Frame of the peer of a session to the engine
  function void peer_frame(int sid, logic [7:0] flags, logic [31:0] ack, logic [15:0] window);
    mz_model_session session = env.model.sessions[sid];
    mz_frame frame = new();
    mz_bytes_t empty;
    frame.data = mz_build_frame(
        session.src_mac,
        session.dst_mac,
        session.vlan_on,
        session.vlan_tci,
        8'h00,
        16'h0100,
        8'd64,
        session.dst_ip,
        session.src_ip,
        session.dst_port,
        session.src_port,
        session.rcv_nxt,
        ack,
        flags,
        window,
        1'b0,
        32'h0,
        32'h0,
        empty
    );
    env.model.rx_frame(frame);
    env.model.settle_all();
  endfunction

  function void model_send(int sid, int offset, int len, logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    mz_bytes_t data;
    for (int i = 0; i < len; i++) data.push_back(8'(i * 13 + sid));
    env.model.buffer_write(offset, data);
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(sid);
    word.hbuf_offset = 16'(offset);
    word.len = 16'(len);
    model_command({word});
    // No wire decides the order here, so queued messages start as soon as they may
    env.model.settle_all();
  endfunction

  function void model_tick(logic [31:0] instr);
    mz_tick item = make_tick(instr, 64'd42);
    item.last_beat_cycle = mz_now();
    env.model.tick(item);
    env.model.settle_all();
  endfunction

  // Payload sizes of the frames of a session the model expects
  function string sizes_of(int sid);
    string text = "";
    foreach (env.model.frames[i])
    if (env.model.frames[i].sid == sid)
      text = {
        text,
        $sformatf("%0d ", env.model.frames[i].data.size() - env.model.frames[i].payload_offset)
      };
    return text;
  endfunction

  // Expected event of a type and key, or null
  function mz_expect_event expected(mz_pkg::evt_type_e etype, int key);
    foreach (env.model.events[i])
    if (env.model.events[i].etype == etype && env.model.events[i].key == key)
      return env.model.events[i];
    return null;
  endfunction

  // Host records around fires, a held message, a FIN and a RST, all on the model
  function void host_messages(ref longint cycle);
    mz_model_session tls128 = env.model.sessions[2];
    mz_model_session tls256 = env.model.sessions[3];
    mz_pkg::cmd_arm_w1_t price = '0;
    mz_expect_event item;
    logic [31:0] start;
    longint unsigned record;

    // A record that fits starts at once, in segments of at most mss
    progress("record of 3,000 bytes on session 2");
    record = tls128.rec_seq;
    start  = tls128.snd_nxt;
    model_send(2, 4096, 3000, 16'd100);
    check(sizes_of(2) == "1448 1448 126 ", $sformatf(
          "segments of 1448, 1448 and 126 bytes, saw %s", sizes_of(2)));
    check(tls128.rec_seq == record + 1 && tls128.snd_nxt == start + 32'd3022,
          "the record takes one record number and 3,022 bytes");
    emit(cycle);

    // A message that fits neither the window nor an idle session waits, and fires go ahead
    progress("held record and fires ahead of it");
    peer_frame(2, TcpFlagAck, tls128.snd_una, 16'd60);
    start = tls128.snd_nxt;
    model_send(2, 8192, 5000, 16'd101);
    check(env.model.waiting[2].size() == 1 && env.model.frames.size() == 0,
          "the 5,022-byte record waits for a window of 7,680 bytes");
    price.price = 64'd0;
    model_command({
                  arm_word0(
                      mz_pkg::OP_ARM,
                      10,
                      2,
                      32'h00abc010,
                      1'b1,
                      mz_pkg::COND_ANY,
                      4,
                      mz_pkg::SPEC_HEADER,
                      16'd102
                  ),
                  price
                  });
    model_tick(32'h00abc010);
    check(
        env.model.frames.size() == 1 && env.model.frames[0].seq == start &&
              env.model.frames[0].recipe.rec_seq == record + 1,
        "the fire goes ahead of the record");
    emit(cycle);

    // A fire refused by the window leaves its record to the held message
    peer_frame(2, TcpFlagAck, tls128.snd_una, 16'd28);
    model_tick(32'h00abc010);
    check(env.model.frames.size() == 1 && env.model.frames[0].abort,
          "the refused fire ends its frame with the abort flag");
    check(tls128.rec_seq == record + 2, "the refused fire takes no record");
    emit(cycle);
    peer_frame(2, TcpFlagAck, tls128.snd_nxt, 16'hffff);
    check(
        env.model.waiting[2].size() == 0 && tls128.rec_seq == record + 3 &&
              env.model.frames.size() == 4 && env.model.frames[0].seq == start + 32'd224,
        "the held record starts behind the fire when the window opens");
    emit(cycle);
    model_tick(32'h00abc010);
    check(env.model.frames.size() == 1 && env.model.frames[0].recipe.rec_seq == record + 3,
          "the next fire takes the next record");
    emit(cycle);

    // FIN during a record: the record finishes before the handback
    progress("FIN during a record on session 3");
    start  = tls256.snd_nxt;
    record = tls256.rec_seq;
    model_send(3, 16384, 4000, 16'd103);
    peer_frame(3, TcpFlagAck | TcpFlagFin, tls256.snd_una, 16'hffff);
    item = expected(mz_pkg::EVT_HANDBACK, 3);
    check(
        item != null && item.beats[0][63:32] == start + 32'd4022 &&
              item.beats[1][63:0] == record + 1 && item.beats[1][111:96] == 0,
        "HANDBACK after FIN covers the whole record");
    check(env.model.frames.size() == 3, "every segment of the record still goes");
    emit(cycle);

    // RST after the first segment: the cut record counts as consumed
    progress("RST after the first segment of a record on session 2");
    start  = tls128.snd_nxt;
    record = tls128.rec_seq;
    model_send(2, 24576, 4000, 16'd104);
    begin
      mz_expect_frame first = env.model.frames.pop_front();
      env.pcap.write(first.data, cycle);
      env.model.frame_left(first, first.data.size() - first.payload_offset);
      cycle += 100;
    end
    peer_frame(2, TcpFlagAck | TcpFlagRst, tls128.snd_una, 16'hffff);
    check(expected(mz_pkg::EVT_HANDBACK, 2) == null && !tls128.installed,
          "the handback waits for the wire");
    env.model.handback_seen(2);
    item = expected(mz_pkg::EVT_HANDBACK, 2);
    check(
        item != null && item.beats[0][63:32] == start + 32'd1448 &&
              item.beats[1][63:0] == record + 1 && item.beats[1][111:96] == 16'd1448,
        "HANDBACK after RST reports 1,448 bytes sent and the record consumed");
    item = expected(mz_pkg::EVT_DONE, 104);
    check(item != null && item.beats[0][47:40] == 8'h0d && item.beats[0][127:64] == 64'd1448,
          "the cut HOST_SEND completes with HANDED_BACK and 1,448 bytes");
    check(env.model.frames.size() == 0, "the rest of the cut record is not expected");
  endfunction
endclass
