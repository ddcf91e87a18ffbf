// Test base and command helpers

class mz_session_cfg;
  int sid;
  mz_pkg::mode_e mode;
  bit vlan_on;
  logic [15:0] vlan_tci;
  bit ts_on;
  int mss;
  int peer_wscale;
  int own_wscale;
  int cwnd_floor;
  int rate_burst;
  int rate_period;
  logic [47:0] local_mac;
  logic [47:0] peer_mac;
  logic [31:0] local_ip;
  logic [31:0] peer_ip;
  logic [15:0] local_port;
  logic [15:0] peer_port;
  logic [31:0] snd_nxt;
  logic [31:0] rcv_nxt;
  logic [15:0] peer_wnd;
  logic [15:0] rcv_wnd;
  longint unsigned rec_seq;
  logic [255:0] key;
  logic [95:0] iv;
  logic [31:0] ts_recent;
  logic [31:0] ts_offset;
  logic [39:0] ring_base;
  int ring_log2;
  logic [7:0] ttl;
  logic [7:0] tos;
  logic [15:0] ip_id;

  function new(int sid);
    this.sid = sid;
    mode = mz_pkg::MODE_TCP;
    vlan_on = 1'b0;
    vlan_tci = 16'h0064;
    ts_on = 1'b0;
    mss = 1448;
    peer_wscale = 7;
    own_wscale = 7;
    cwnd_floor = 4;
    rate_burst = 0;
    rate_period = 0;
    local_mac = 48'h02_00_00_00_10_00 + 48'(sid);
    peer_mac = 48'h02_00_00_00_20_00 + 48'(sid);
    local_ip = 32'h0a01_0007;
    peer_ip = 32'h0a09_0402;
    local_port = 16'd40112 + 16'(sid);
    peer_port = 16'd9443;
    snd_nxt = 32'h1a2b_0000 + 32'(sid) * 32'h0100_0000;
    rcv_nxt = 32'h00c0_ffee + 32'(sid);
    peer_wnd = 16'd512;
    rcv_wnd = 16'd512;
    rec_seq = 7;
    key = '0;
    iv = '0;
    ts_recent = 32'h0000_1000;
    ts_offset = 32'h0;
    ring_base = 40'h00_0010_0000 * 40'(sid + 1);
    ring_log2 = 20;
    ttl = 8'd64;
    tos = 8'h00;
    ip_id = 16'h1000 + 16'(sid);
  endfunction
endclass

class mz_patch_cfg;
  int offset;
  int width;
  mz_pkg::patch_kind_e kind;
  int arg;

  function new(int offset, int width, mz_pkg::patch_kind_e kind, int arg = 0);
    this.offset = offset;
    this.width = width;
    this.kind = kind;
    this.arg = arg;
  endfunction
endclass

virtual class mz_test;
  mz_tb_env env;
  string name;
  longint watchdog_cycles;
  int failures;
  int checks;

  function new(mz_tb_env env, string name);
    this.env = env;
    this.name = name;
    watchdog_cycles = 200000;
    failures = 0;
    checks = 0;
  endfunction

  pure virtual task body();

  function void progress(string text);
    $display("[%0d] %s: %s", mz_now(), name, text);
  endfunction

  // Test-level check
  function void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s: check failed: %s", name, text);
    end
  endfunction

  task watchdog();
    env.wait_cycles(int'(watchdog_cycles));
    $error("%s: watchdog expired after %0d cycles", name, watchdog_cycles);
    $display("TEST FAILED");
    env.close();
    $finish;
  endtask

  virtual task execute();
    int errors;
    bit ready;
    progress("start");
    env.start();
    fork
      watchdog();
    join_none
    env.apply_reset();
    env.wait_ready(ready);
    if (!ready) begin
      env.close();
      $display("TEST FAILED");
      return;
    end
    progress("engine ready");
    write_reg(12'h008, 32'h1);
    body();
    drain();
    if (env.model_on) env.scoreboard.final_check();
    env.close();
    errors = failures + env.scoreboard.mismatches + env.peer.bad_checksums + env.ddr.hazard_errors;
    progress($sformatf(
             "%0d checks, %0d failed, %0d scoreboard mismatches",
             checks,
             failures,
             env.scoreboard.mismatches
             ));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
  endtask

  // Let the engine go quiet
  task drain(int cycles = 3000);
    int quiet = 0;
    for (int i = 0; i < cycles && quiet < 400; i++) begin
      env.wait_cycles(1);
      if (env.mac_tx.vif.tvalid || env.host.evt.tvalid || env.mac_rx.backlog() > 0) quiet = 0;
      else quiet++;
    end
  endtask

  // Send a command to the engine and to the model at once
  task command(logic [127:0] words[$]);
    if (env.model_on) begin
      env.model.command(words);
      env.scoreboard.flush();
    end
    env.host.command(words);
    if (env.model_on) env.model.command_accepted(words[0], mz_now());
  endtask

  // Run an outside checker on the capture; it must exit 0
  function void run_checker(string script, string arguments);
    string line = {"python3 dv/scripts/", script, " ", arguments};
    int code;
    env.pcap.flush();
    env.keylog.flush();
    progress({"running ", line});
    code = $system(line);
    check(code == 0, $sformatf("%s exited %0d", script, code));
  endfunction

  function void check_capture();
    run_checker("check_pcap.py", {env.run_name, ".pcap"});
  endfunction

  function void check_records(bit with_tshark);
    run_checker("check_tls.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
    if (with_tshark)
      run_checker("check_tshark.py", {env.run_name, ".pcap ", env.run_name, ".keylog"});
  endfunction

  // Take keys and secrets of a generated TLS session and log them
  function void tls_session(mz_session_cfg cfg, int index);
    string path;
    int fd;
    int found = 0;
    if (!$value$plusargs("CASES=%s", path)) path = "dv/tests/cases";
    path = {path, "/tls_sessions.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot read %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      string line;
      int number;
      int bits;
      string random;
      string secrets[4];
      string key_text;
      string iv_text;
      void'($fgets(line, fd));
      if (line.len() < 10 || line[0] == "#") continue;
      if ($sscanf(
              line,
              "%d %d %s %s %s %s %s %s %s",
              number,
              bits,
              random,
              secrets[0],
              secrets[1],
              secrets[2],
              secrets[3],
              key_text,
              iv_text
          ) != 9 || number != index)
        continue;
      found = 1;
      cfg.mode = (bits == 256) ? mz_pkg::MODE_AES256 : mz_pkg::MODE_AES128;
      void'($sscanf(key_text, "%h", cfg.key));
      void'($sscanf(iv_text, "%h", cfg.iv));
      // The file holds the key bytes in order, the install field the number
      if (bits == 128) cfg.key = cfg.key >> 128;
      env.keylog.session(cfg.sid, random,
                         (bits == 256) ? "TLS_AES_256_GCM_SHA384" : "TLS_AES_128_GCM_SHA256",
                         cfg.local_ip, cfg.local_port, cfg.peer_ip, cfg.peer_port, cfg.rec_seq,
                         cfg.snd_nxt, cfg.rcv_nxt);
      foreach (secrets[i]) begin
        string label[4] = '{
            "CLIENT_HANDSHAKE_TRAFFIC_SECRET",
            "SERVER_HANDSHAKE_TRAFFIC_SECRET",
            "CLIENT_TRAFFIC_SECRET_0",
            "SERVER_TRAFFIC_SECRET_0"
        };
        env.keylog.secret(label[i], random, secrets[i].substr(0, (bits == 256) ? 95 : 63));
      end
    end
    $fclose(fd);
    check(found == 1, $sformatf("TLS session %0d found in %s", index, path));
  endfunction

  // Wait for the completion of a tag
  task wait_done(logic [15:0] tag, output mz_event done, input int limit = 5000);
    done = null;
    for (int cycle = 0; cycle < limit; cycle++) begin
      foreach (env.host.event_log[i]) begin
        mz_event item = env.host.event_log[i];
        if (item.etype == mz_pkg::EVT_DONE && item.beats[0][31:16] == tag) begin
          done = item;
          return;
        end
      end
      env.wait_cycles(1);
    end
    $error("%s: no completion for tag %0d in %0d cycles", name, tag, limit);
  endtask

  task write_reg(logic [11:0] addr, logic [31:0] data);
    if (env.model_on) env.model.register_write(addr, data);
    env.host.write_reg(addr, data);
    if (env.model_on) env.model.register_done(addr, data);
  endtask

  task write_buffer(int offset, mz_bytes_t bytes);
    env.model.buffer_write(offset, bytes);
    env.host.write_buffer(offset, bytes);
  endtask

  // SESS_INSTALL and the peer's side of the session
  task install(mz_session_cfg cfg, output logic [15:0] tag);
    mz_pkg::cmd_install_w0_t w0 = '0;
    mz_pkg::cmd_install_w1_t w1 = '0;
    mz_pkg::cmd_install_w2_t w2 = '0;
    mz_pkg::cmd_install_w3_t w3 = '0;
    mz_pkg::cmd_install_w6_t w6 = '0;
    mz_pkg::cmd_install_w7_t w7 = '0;
    mz_peer_session peer;
    tag = env.host.take_tag();
    w0.opcode = mz_pkg::OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.tag = tag;
    w0.sid = 6'(cfg.sid);
    w0.mode = cfg.mode;
    w0.vlan_en = cfg.vlan_on;
    w0.ts_en = cfg.ts_on;
    w0.vlan_tci = cfg.vlan_tci;
    w0.mss = 16'(cfg.mss);
    w0.peer_wscale = 4'(cfg.peer_wscale);
    w0.own_wscale = 4'(cfg.own_wscale);
    w0.cwnd_floor = 8'(cfg.cwnd_floor);
    w0.rate_burst = 16'(cfg.rate_burst);
    w0.rate_period = 16'(cfg.rate_period);
    w1.dst_mac = cfg.peer_mac;
    w1.src_mac = cfg.local_mac;
    w1.ts_recent = cfg.ts_recent;
    w2.src_ip = cfg.local_ip;
    w2.dst_ip = cfg.peer_ip;
    w2.src_port = cfg.local_port;
    w2.dst_port = cfg.peer_port;
    w2.snd_nxt = cfg.snd_nxt;
    w3.rcv_nxt = cfg.rcv_nxt;
    w3.peer_wnd = cfg.peer_wnd;
    w3.rcv_wnd = cfg.rcv_wnd;
    w3.rec_seq = cfg.rec_seq;
    w6.iv = cfg.iv;
    w6.ts_offset = cfg.ts_offset;
    w7.ring_base = cfg.ring_base;
    w7.ring_log2 = 8'(cfg.ring_log2);
    w7.ip_ttl = cfg.ttl;
    w7.ip_tos = cfg.tos;
    w7.ip_id = cfg.ip_id;
    peer = env.peer.by_sid(cfg.sid);
    if (peer == null) begin
      peer = new(cfg.sid);
      env.peer.sessions.push_back(peer);
    end
    peer.tls = (cfg.mode != mz_pkg::MODE_TCP);
    peer.vlan_on = cfg.vlan_on;
    peer.vlan_tci = cfg.vlan_tci;
    peer.engine_mac = cfg.local_mac;
    peer.peer_mac = cfg.peer_mac;
    peer.engine_ip = cfg.local_ip;
    peer.peer_ip = cfg.peer_ip;
    peer.engine_port = cfg.local_port;
    peer.peer_port = cfg.peer_port;
    peer.ts_on = cfg.ts_on;
    peer.ts_clock = cfg.ts_recent;
    peer.rcv_nxt = cfg.snd_nxt;
    peer.snd_nxt = cfg.rcv_nxt;
    peer.window_bytes = int'(cfg.peer_wnd) << cfg.peer_wscale;
    peer.wscale = cfg.peer_wscale;
    peer.closed = 1'b0;
    command({w0, w1, w2, w3, cfg.key[127:0], cfg.key[255:128], w6, w7});
  endtask

  // TMPL_LOAD of a body placed in the host buffer first
  task template_load(int tmpl, int sid, mz_bytes_t body, mz_patch_cfg patches[$], int offset,
                     output logic [15:0] tag);
    mz_pkg::cmd_tmpl_load_t head = '0;
    logic [127:0] words[$];
    write_buffer(offset, body);
    tag = env.host.take_tag();
    head.opcode = mz_pkg::OP_TMPL_LOAD;
    head.tag = tag;
    head.tmpl = 9'(tmpl);
    head.sid = 6'(sid);
    head.len = 9'(body.size());
    head.npatch = 4'(patches.size());
    head.hbuf_offset = 16'(offset);
    words.push_back('0);
    for (int i = 0; i < patches.size(); i++) begin
      mz_pkg::patch_desc_t desc = '0;
      if (i % 4 == 0) words.push_back('0);
      desc.offset = 8'(patches[i].offset);
      desc.width = 5'(patches[i].width);
      desc.kind = patches[i].kind;
      desc.arg = 8'(patches[i].arg);
      words[1+i/4][i%4*32+:32] = desc;
    end
    head.words = 8'(words.size());
    words[0]   = head;
    command(words);
  endtask

  function logic [127:0] arm_word0(mz_pkg::opcode_e opcode, int trg, int tmpl, logic [31:0] instr,
                                   bit side, mz_pkg::cond_e cond, int fires, mz_pkg::spec_e spec,
                                   logic [15:0] tag);
    mz_pkg::cmd_arm_w0_t w0 = '0;
    w0.opcode = opcode;
    w0.words = 8'd2;
    w0.tag = tag;
    w0.trg = 12'(trg);
    w0.tmpl = 9'(tmpl);
    w0.side = mz_pkg::side_e'(side);
    w0.cond = cond;
    w0.spec = spec;
    w0.fires = 8'(fires);
    w0.instr = instr;
    return w0;
  endfunction

  task arm(int trg, int tmpl, logic [31:0] instr, bit side, mz_pkg::cond_e cond, longint price,
           int fires, mz_pkg::spec_e spec, output logic [15:0] tag);
    mz_pkg::cmd_arm_w1_t w1 = '0;
    tag = env.host.take_tag();
    w1.price = price;
    command({arm_word0(mz_pkg::OP_ARM, trg, tmpl, instr, side, cond, fires, spec, tag), w1});
  endtask

  task modify(int trg, int tmpl, logic [31:0] instr, bit side, mz_pkg::cond_e cond, longint price,
              int fires, mz_pkg::spec_e spec, output logic [15:0] tag);
    mz_pkg::cmd_arm_w1_t w1 = '0;
    tag = env.host.take_tag();
    w1.price = price;
    command({arm_word0(mz_pkg::OP_MODIFY, trg, tmpl, instr, side, cond, fires, spec, tag), w1});
  endtask

  task disarm(int trg, output logic [15:0] tag);
    mz_pkg::cmd_disarm_t word = '0;
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_DISARM;
    word.words = 8'd1;
    word.tag = tag;
    word.trg = 12'(trg);
    command({word});
  endtask

  task handback(int sid, output logic [15:0] tag);
    mz_pkg::cmd_handback_t word = '0;
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_SESS_HANDBACK;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(sid);
    command({word});
  endtask

  task host_send(int sid, int offset, int len, bit raw, output logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    tag = env.host.take_tag();
    word.opcode = raw ? mz_pkg::OP_RAW_SEND : mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(sid);
    word.hbuf_offset = 16'(offset);
    word.len = 16'(len);
    command({word});
  endtask

  // Send a tick and return its model record
  task tick(logic [31:0] instr, bit side, longint price, longint qty = 100);
    mz_tick item = new(instr, side, price, qty);
    item.feed_time = 32'(mz_now());
    env.feed.send(item);
  endtask

  // Wait for a completion and check its status
  task expect_ok(logic [15:0] tag, string what);
    mz_event done;
    wait_done(tag, done);
    if (done != null) begin
      mz_pkg::evt_done_t fields = done.beats[0];
      check(fields.status == mz_pkg::ST_OK, $sformatf(
            "%s completed with %s", what, fields.status.name()));
    end else check(1'b0, $sformatf("%s never completed", what));
  endtask

  function int count_events(mz_pkg::evt_type_e etype);
    int count = 0;
    foreach (env.host.event_log[i]) if (env.host.event_log[i].etype == etype) count++;
    return count;
  endfunction
endclass

function automatic mz_patch_cfg mz_patch(int offset, int width, mz_pkg::patch_kind_e kind,
                                         int arg = 0);
  mz_patch_cfg item = new(offset, width, kind, arg);
  return item;
endfunction

// Helpers shared by the top-level tests
virtual class mz_top_test extends mz_test;
  function new(mz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // FIX-like order body that ends in a checksum field
  function mz_bytes_t order_body(int len, int sid);
    mz_bytes_t body;
    string tail = "|10=000|";
    string text = $sformatf("8=FIX.4.4|9=%03d|35=D|49=MZ%02d|56=EXCH|11=", len, sid);
    foreach (text[i]) body.push_back(text[i]);
    while (body.size() < len - tail.len()) body.push_back(8'h41 + 8'(body.size() % 26));
    foreach (tail[i]) body.push_back(tail[i]);
    return body;
  endfunction

  // One field of every patch kind, within 32 bytes in 3 blocks
  function void order_patches(int len, ref mz_patch_cfg patches[$]);
    patches.delete();
    patches.push_back(mz_patch(32, 10, mz_pkg::PATCH_ASCII_CTR, 0));
    patches.push_back(mz_patch(42, 6, mz_pkg::PATCH_BCD_TIME, 0));
    patches.push_back(mz_patch(48, 4, mz_pkg::PATCH_BIN_CTR, 1));
    patches.push_back(mz_patch(52, 8, mz_pkg::PATCH_TICK_BIN, 2));
    patches.push_back(mz_patch(len - 4, 3, mz_pkg::PATCH_SUM8, 0));
  endfunction

  // Install a session and wait for its completion
  task open_session(mz_session_cfg cfg);
    logic [15:0] tag;
    install(cfg, tag);
    expect_ok(tag, $sformatf("SESS_INSTALL of session %0d", cfg.sid));
  endtask

  task load_order(int tmpl, int sid, int len);
    mz_patch_cfg patches[$];
    logic [15:0] tag;
    order_patches(len, patches);
    template_load(tmpl, sid, order_body(len, sid), patches, 256 * (tmpl % 64), tag);
    expect_ok(tag, $sformatf("TMPL_LOAD of template %0d", tmpl));
  endtask

  task arm_ok(int trg, int tmpl, logic [31:0] instr, longint price, int fires = 1,
              mz_pkg::spec_e spec = mz_pkg::SPEC_HEADER, bit side = 1'b1,
              mz_pkg::cond_e cond = mz_pkg::COND_LE);
    logic [15:0] tag;
    arm(trg, tmpl, instr, side, cond, price, fires, spec, tag);
    expect_ok(tag, $sformatf("ARM of trigger %0d", trg));
  endtask

  // Completion status of a tag
  task done_status(logic [15:0] tag, output logic [7:0] status, output logic [63:0] detail);
    mz_event done;
    wait_done(tag, done);
    status = 8'hff;
    detail = '0;
    if (done != null) begin
      status = done.beats[0][47:40];
      detail = done.beats[0][127:64];
    end
  endtask

  // Wait until a number of events of a type have arrived
  task wait_events(mz_pkg::evt_type_e etype, int count, int limit = 5000);
    for (int cycle = 0; cycle < limit && count_events(etype) < count; cycle++) env.wait_cycles(1);
    check(
        count_events(etype) >= count, $sformatf(
        "%0d %s events within %0d cycles, saw %0d", count, etype.name(), limit, count_events(etype)
        ));
  endtask

  function int fires_of(int trg);
    int count = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg) count++;
    end
    return count;
  endfunction

  function int refusals_of(int trg, int reason = -1);
    int count = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_REFUSED && int'(item.beats[0][35:24]) == trg &&
          (reason < 0 || int'(item.beats[0][39:36]) == reason))
        count++;
    end
    return count;
  endfunction

  // Whole fire frames on the wire for a trigger
  function int frames_of(int trg);
    int count = 0;
    foreach (env.scoreboard.fire_triggers[i]) if (env.scoreboard.fire_triggers[i] == trg) count++;
    return count;
  endfunction

  // Tick to wire: the first frame with payload after a tick, of one session when given
  function longint latency_since(mz_tick tick_item, int sid = -1);
    foreach (env.mac_tx.history[i]) begin
      mz_frame   frame = env.mac_tx.history[i];
      mz_segment segment;
      if (frame.first_valid_cycle < tick_item.last_beat_cycle) continue;
      segment = mz_parse_frame(frame.data);
      if (!segment.valid || (segment.payload.size() == 0 && !frame.aborted)) continue;
      if (sid >= 0 && segment.src_port != env.model.sessions[sid].src_port) continue;
      return frame.first_valid_cycle - tick_item.last_beat_cycle;
    end
    return -1;
  endfunction

  task send_tick(mz_tick tick_item);
    tick_item.feed_time = 32'(mz_now());
    env.feed.send(tick_item);
  endtask

  function mz_tick make_tick(logic [31:0] instr, longint price, bit side = 1'b1, longint qty = 100);
    mz_tick item = new(instr, side, price, qty);
    return item;
  endfunction

  // A FIN or host drain that meets a started message ends once the peer has acknowledged
  // every byte, while the model predicts HANDBACK as the drain begins. Wait for that
  // prediction, then take the peer's frames during the drain as the session's own and
  // expect snd_una at the end of what was sent.
  task expect_drain_ack(int sid, int limit = 20000);
    for (int cycle = 0; cycle < limit; cycle++) begin
      foreach (env.model.events[i]) begin
        mz_expect_event item = env.model.events[i];
        if (item.etype == mz_pkg::EVT_HANDBACK && item.key == sid) begin
          item.beats[0][95:64] = env.model.sessions[sid].snd_nxt;
          env.model.stopping[sid] = 1'b1;
          return;
        end
      end
      env.wait_cycles(1);
    end
    check(1'b0, $sformatf("the model predicts the HANDBACK of session %0d", sid));
  endtask
endclass

// Table filling shared by the fill and churn tests
virtual class mz_fill_test extends mz_top_test;
  logic [31:0] fill_instr[int];
  int fill_ids[$];

  function new(mz_tb_env env, string name);
    super.new(env, name);
    watchdog_cycles = 2000000;
  endfunction

  // Arm many triggers in long bursts and wait for every completion
  task arm_many(int ids[$], logic [31:0] instrs[$], int tmpl);
    logic [127:0] burst[$];
    logic [15:0] strb[$];
    logic [1:0] resp;
    int done_before = count_events(mz_pkg::EVT_DONE);
    foreach (ids[i]) begin
      mz_pkg::cmd_arm_w1_t w1 = '0;
      logic [127:0] words[$];
      logic [15:0] tag = env.host.take_tag();
      w1.price = 64'd1;
      words = {
        arm_word0(
            mz_pkg::OP_ARM,
            ids[i],
            tmpl,
            instrs[i],
            1'b0,
            mz_pkg::COND_EQ,
            1,
            mz_pkg::SPEC_HEADER,
            tag
        ),
        w1
      };
      env.model.command(words);
      burst.push_back(words[0]);
      burst.push_back(words[1]);
      strb.push_back(16'hffff);
      strb.push_back(16'hffff);
      if (burst.size() == 128 || i == ids.size() - 1) begin
        env.host.write_window(20'h00000, burst, strb, resp);
        check(resp == 2'b00, "command burst accepted");
        burst.delete();
        strb.delete();
      end
    end
    wait_events(mz_pkg::EVT_DONE, done_before + ids.size(), 40 * ids.size() + 5000);
    env.scoreboard.flush();
  endtask

  // Fill the table to a fraction with triggers that never hit the test ticks
  task fill_table(int percent, int tmpl);
    int ids[$];
    logic [31:0] instrs[$];
    int target = mz_pkg::CfgTriggers * percent / 100;
    for (int trg = 0; ids.size() < target && trg < mz_pkg::CfgTriggers; trg++) begin
      if (trg % 16 == 15) continue;
      ids.push_back(trg);
      instrs.push_back({8'h5a, 24'(env.prng.word())});
      fill_instr[trg] = instrs[$];
    end
    progress($sformatf("arming %0d triggers, %0d%% of %0d", ids.size(), percent, mz_pkg::CfgTriggers
             ));
    arm_many(ids, instrs, tmpl);
    fill_ids = ids;
  endtask

  function int table_full_count();
    int count = 0;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_DONE && item.beats[0][47:40] == 8'h08) count++;
    end
    return count;
  endfunction

  // Tick to wire of one hit, spec=header, on an idle port
  task measure(int trg, int tmpl, logic [31:0] instr, ref longint worst);
    mz_tick hit = make_tick(instr, 64'd7);
    longint latency;
    arm_ok(trg, tmpl, instr, 64'd7, 1, mz_pkg::SPEC_HEADER);
    env.wait_cycles(100);
    send_tick(hit);
    env.wait_cycles(400);
    latency = latency_since(hit);
    check(latency >= 0, $sformatf("trigger %0d sent a frame", trg));
    progress($sformatf("trigger %0d: tick to wire %0d cycles", trg, latency));
    if (latency > worst) worst = latency;
  endtask
endclass
