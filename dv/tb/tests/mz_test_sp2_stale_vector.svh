// Hit just behind a message start that meets a resend, and just behind a handback

class mz_test_sp2_stale_vector extends mz_tls_send_test;
  localparam int SidX = 46;
  localparam int SidZ = 47;
  localparam int Tmpl = 157;
  localparam int Trg = 1600;
  localparam int Body = 200;
  localparam int MessageLen = 2000;
  localparam int RecordLen = MessageLen + 22;
  localparam int Offset = 8192;
  localparam int LostOffset = 16384;
  localparam int LostLen = 300;
  localparam logic [31:0] Instr = 32'h00ec002e;
  // Interface guide, "Host sends and raw frames": a hit goes ahead of the message when its
  // tick's last beat is accepted no later than StartBound cycles after the HOST_SEND word
  localparam int StartBound = 11;
  // The guide gives no such bound for SESS_HANDBACK; the HOST_SEND bound is taken for it,
  // so only ticks later than that are checked
  localparam int HandbackBound = StartBound;

  function new(mz_tb_env env);
    super.new(env, "sp2_stale_vector");
    watchdog_cycles = 900000;
  endfunction

  function logic [127:0] send_word(output logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(SidX);
    word.hbuf_offset = 16'(Offset);
    word.len = 16'(MessageLen);
    return word;
  endfunction

  // Cycle of the last beat of a command write on the command window
  task word_taken(output longint cycle);
    do
      env.wait_cycles(1);
    while (!(env.host.win.wvalid && env.host.win.wready && env.host.win.wlast));
    cycle = mz_now();
  endtask

  // HOST_SEND alone: cycles to its last command beat and to the first segment's first beat
  task host_alone(output longint lead, output longint first_segment);
    logic [127:0] word;
    logic [15:0] tag;
    logic [31:0] seq = env.model.snd_nxt_of(SidX);
    longint written;
    longint taken;
    mz_frame frame;
    bit ok;
    write_buffer(Offset, pattern(MessageLen, 3));
    word = send_word(tag);
    env.model.command({word});
    written = mz_now();
    fork
      env.host.command({word});
      word_taken(taken);
    join
    wait_frame_at(SidX, seq, written, frame);
    lead = taken - written;
    first_segment = (frame == null) ? -1 : frame.first_valid_cycle - written;
    send_done(tag, "HOST_SEND alone", ok);
    wait_rx_idle();
  endtask

  // Message of three segments on Z whose first the peer loses, with ACKs held. A segment
  // acknowledged first moves snd_una past the last recovery point, because duplicate ACKs at
  // that point start no fast retransmit.
  task lose_first(output logic [31:0] lost, output logic [15:0] tag);
    mz_peer_session peer = env.peer.by_sid(SidZ);
    int induced = peer.induced.size();
    int segments;
    bit ok;
    send_message(SidZ, LostOffset + 512, 100, peer.data_segments + 7, tag);
    send_done(tag, "HOST_SEND of one segment", ok);
    for (int i = 0; i < 3000 && peer.rcv_nxt != env.model.snd_nxt_of(SidZ); i++) env.wait_cycles(1);
    wait_rx_idle();
    segments = peer.data_segments;
    env.peer.suspend_acks(SidZ, 1'b1);
    peer.drop_list.push_back(peer.data_segments);
    send_message(SidZ, LostOffset, LostLen, peer.data_segments, tag);
    for (int i = 0; i < 3000 && peer.data_segments < segments + 3; i++) env.wait_cycles(1);
    env.wait_cycles(200);
    check(peer.induced.size() == induced + 1, "session Z lost its first segment");
    lost = peer.induced[$];
    env.keylog.induced(SidZ, lost);
  endtask

  // Three duplicate ACKs start the resend of the lost segment
  task dup_acks();
    mz_peer_session peer = env.peer.by_sid(SidZ);
    repeat (3) env.peer.send_dup_ack(peer);
    env.peer.suspend_acks(SidZ, 1'b0);
  endtask

  // Resend alone: cycles from the first duplicate ACK to the resend's first beat
  task resend_alone(output longint delay);
    logic [31:0] lost;
    logic [15:0] tag;
    longint start;
    mz_frame_q found;
    bit ok;
    lose_first(lost, tag);
    start = mz_now();
    dup_acks();
    for (int i = 0; i < 3000 && found.size() == 0; i++) begin
      found = frames_at(SidZ, lost, start);
      if (found.size() == 0) env.wait_cycles(1);
    end
    delay = (found.size() == 0) ? -1 : found[0].first_valid_cycle - start;
    send_done(tag, "HOST_SEND with a lost segment", ok);
    wait_rx_idle();
  endtask

  // HOST_SEND on X offset cycles after Z's duplicate ACKs start, and a tick on X whose last
  // beat comes just past StartBound
  task race(int offset, int after, longint lead, longint first_segment, output bit resend_first);
    logic [127:0] word;
    logic [15:0] tag;
    logic [15:0] lost_tag;
    logic [31:0] lost;
    logic [31:0] seq;
    longint unsigned record;
    longint start;
    longint written;
    longint taken;
    longint relative;
    mz_tick hit = make_tick(Instr, 64'd1);
    mz_event outcome;
    mz_frame_q resent;
    bit fire_first;
    bit ok;

    lose_first(lost, lost_tag);
    seq = env.model.snd_nxt_of(SidX);
    record = env.model.sessions[SidX].rec_seq;
    write_buffer(Offset, pattern(MessageLen, offset + 60));
    word = send_word(tag);
    env.model_ticks = 1'b0;
    fork
      begin
        if (offset < 0) env.wait_cycles(-offset);
        start = mz_now();
        dup_acks();
      end
      begin
        if (offset > 0) env.wait_cycles(offset);
        written = mz_now();
        fork
          env.host.command({word});
          word_taken(taken);
          begin
            env.wait_cycles(int'(lead) + StartBound + after - 2);
            send_tick(hit);
          end
        join
      end
    join

    // Order in the model by the guide's bound
    relative   = hit.last_beat_cycle - taken;
    fire_first = relative <= StartBound;
    if (fire_first) begin
      env.model.tick(hit);
      env.model.command({word});
    end else begin
      env.model.command({word});
      env.model.tick(hit);
    end
    env.scoreboard.flush();
    env.model_ticks = 1'b1;
    wait_outcome(Trg, written, outcome, 20000);
    send_done(tag, "HOST_SEND racing the resend", ok);
    send_done(lost_tag, "HOST_SEND with a lost segment", ok);

    // Where the resend fell against the message's first segment alone
    for (int i = 0; i < 3000 && resent.size() == 0; i++) begin
      resent = frames_at(SidZ, lost, start);
      if (resent.size() == 0) env.wait_cycles(1);
    end
    resend_first = 1'b0;
    if (resent.size() > 0) begin
      mz_frame first;
      longint  near = resent[0].first_valid_cycle - (written + first_segment);
      wait_frame_at(SidX, seq, written, first);
      resend_first = first != null && resent[0].first_valid_cycle < first.first_valid_cycle;
      progress($sformatf(
               "offset %0d: resend's first beat %0d cycles from the message's first beat alone, %s",
               offset,
               near,
               resend_first ? "ahead of the message" : "behind the message's start"
               ));
    end
    check(resent.size() > 0, $sformatf("offset %0d: session Z resent its lost segment", offset));

    check(outcome != null && outcome.etype == mz_pkg::EVT_FIRED, $sformatf(
          "offset %0d: tick %0d cycles after the HOST_SEND word fired", offset, relative));
    if (outcome != null && outcome.etype == mz_pkg::EVT_FIRED) begin
      logic [31:0] want_seq = fire_first ? seq : seq + 32'(RecordLen);
      longint unsigned want_record = fire_first ? record : record + 1;
      progress($sformatf(
               "offset %0d: tick %0d cycles after the HOST_SEND word, fire at 0x%08x record %0d",
               offset,
               relative,
               seq_of(
                   outcome
               ),
               record_of(
                   outcome
               )
               ));
      check(seq_of(outcome) == want_seq && record_of(outcome) == want_record, $sformatf(
            "offset %0d: fire at 0x%08x record %0d, expected 0x%08x record %0d",
            offset,
            seq_of(
                outcome
            ),
            record_of(
                outcome
            ),
            want_seq,
            want_record
            ));
    end
    wait_rx_idle();
    env.wait_cycles(300);
  endtask

  // SESS_HANDBACK of an idle TLS session and a tick on it just past the bound
  task handback_race(int sid, int index, int after, longint lead);
    mz_session_cfg cfg = new(sid);
    mz_pkg::cmd_handback_t word = '0;
    logic [31:0] instr = 32'h00ed0000 + 32'(sid);
    int trg = 1610 + sid % 16;
    mz_tick hit = make_tick(instr, 64'd1);
    mz_event outcome;
    longint written;
    longint taken;
    longint relative;
    cfg.ts_on   = 1'b1;
    cfg.rec_seq = 2;
    tls_session(cfg, index);
    open_session(cfg);
    load_order(Tmpl + 1 + sid % 8, sid, 120);
    arm_ok(trg, Tmpl + 1 + sid % 8, instr, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    progress($sformatf(
             "session %0d: SESS_HANDBACK and a tick %0d cycles behind its word", sid, after));
    word.opcode = mz_pkg::OP_SESS_HANDBACK;
    word.words = 8'd1;
    word.tag = env.host.take_tag();
    word.sid = 6'(sid);
    env.model_ticks = 1'b0;
    written = mz_now();
    fork
      env.host.command({word});
      word_taken(taken);
      begin
        env.wait_cycles(int'(lead) + after - 2);
        send_tick(hit);
      end
    join
    relative = hit.last_beat_cycle - taken;
    if (relative > HandbackBound) begin
      env.model.command({word});
      env.model.tick(hit);
    end else begin
      env.model.tick(hit);
      env.model.command({word});
    end
    env.scoreboard.flush();
    env.model_ticks = 1'b1;
    wait_outcome(trg, written, outcome, 5000);
    if (outcome != null)
      progress($sformatf(
               "session %0d: tick %0d cycles after the word, %s",
               sid,
               relative,
               outcome.etype == mz_pkg::EVT_FIRED ? "fired" : "refused"
               ));
    if (relative > HandbackBound)
      check(
          outcome != null && outcome.etype == mz_pkg::EVT_REFUSED &&
            int'(outcome.beats[0][39:36]) == mz_pkg::RSN_SESSION,
          $sformatf(
          "session %0d: hit %0d cycles after SESS_HANDBACK refused with SESSION", sid, relative));
    env.wait_cycles(1000);
  endtask

  task body();
    mz_session_cfg cfg_x = new(SidX);
    mz_session_cfg cfg_z = new(SidZ);
    longint lead;
    longint again;
    longint first_segment;
    longint resend_delay;
    int low;
    int high;
    bit first_low;
    bit first_high;
    cfg_x.mss = 1448;
    open_tls(cfg_x, 1, 3);
    cfg_z.mss   = 100;
    cfg_z.ts_on = 1'b1;
    log_plain(cfg_z);
    open_session(cfg_z);
    env.ddr.set_read_latency(120, 120);
    load_order(Tmpl, SidX, Body);
    arm_ok(Trg, Tmpl, Instr, 64'd0, 250, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(400);

    progress("HOST_SEND alone and resend alone, for their timing");
    host_alone(lead, first_segment);
    host_alone(again, first_segment);
    check(lead > 0 && lead == again, $sformatf(
          "the command beat follows the write start by a fixed %0d cycles (%0d)", lead, again));
    resend_alone(resend_delay);
    check(first_segment > 0 && resend_delay > 0, $sformatf(
          "first segment %0d and resend %0d cycles after their starts", first_segment, resend_delay
          ));
    progress($sformatf(
             "first segment %0d cycles after the HOST_SEND write, resend %0d after the duplicate ACKs",
             first_segment,
             resend_delay
             ));

    // Search the offset at which the resend stops going ahead of the message: there the
    // scheduler picks the resend in the cycle the message's start wants
    low  = int'(resend_delay - first_segment) - 4;
    high = low + 400;
    race(low, 1, lead, first_segment, first_low);
    race(high, 2, lead, first_segment, first_high);
    check(!first_low && first_high, $sformatf(
          "the resend goes behind the message's start at offset %0d and ahead at %0d", low, high));
    while (!first_low && first_high && high - low > 1) begin
      int middle = (low + high) / 2;
      bit first;
      race(middle, 1 + middle % 2, lead, first_segment, first);
      if (first) high = middle;
      else low = middle;
    end
    progress($sformatf("the resend goes ahead of the message from offset %0d", high));

    // Both tick times at the two offsets of the boundary
    for (int offset = low; offset <= high; offset++)
      for (int after = 1; after <= 2; after++) race(offset, after, lead, first_segment, first_low);
    check_stream(SidX, "racing session");

    // Ticks just past the bound after a handback
    for (int after = 1; after <= 4; after++)
      handback_race(47 + after, 1 + after, HandbackBound + after, lead);

    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
