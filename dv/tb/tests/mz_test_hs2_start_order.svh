// Tick and message start in the same cycle

class mz_test_hs2_start_order extends mz_tls_send_test;
  localparam int Sid = 12;
  localparam int Tmpl = 12;
  localparam int Trg = 1200;
  localparam int Body = 200;
  localparam int FireLen = Body + 22;
  localparam int MessageLen = 2000;
  localparam int RecordLen = MessageLen + 22;
  localparam int Offset = 8192;
  localparam logic [31:0] Instr = 32'h00c2000c;
  // Interface guide, "Host sends and raw frames": on an idle engine, a hit goes ahead
  // of the message when its tick's last beat is accepted no later than StartBound
  // cycles after the HOST_SEND word
  localparam int StartBound = 11;
  localparam int Span = 6;

  function new(mz_tb_env env);
    super.new(env, "hs2_start_order");
    watchdog_cycles = 900000;
  endfunction

  function logic [127:0] send_word(int seed, output logic [15:0] tag);
    mz_pkg::cmd_send_t word = '0;
    tag = env.host.take_tag();
    word.opcode = mz_pkg::OP_HOST_SEND;
    word.words = 8'd1;
    word.tag = tag;
    word.sid = 6'(Sid);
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

  // HOST_SEND alone: cycles from the start of the command write to its last beat
  task calibrate(output longint lead);
    logic [127:0] word;
    logic [15:0] tag;
    longint written;
    longint taken;
    bit ok;
    write_buffer(Offset, pattern(MessageLen, 3));
    word = send_word(3, tag);
    env.model.command({word});
    written = mz_now();
    fork
      env.host.command({word});
      word_taken(taken);
    join
    lead = taken - written;
    send_done(tag, "HOST_SEND alone", ok);
    wait_rx_idle();
  endtask

  // Tick a given number of cycles after the command write starts, then tell the model
  // the order that the guide gives for the cycle in which the tick was taken
  task race(int delay, output bit fire_first, output longint relative);
    logic [127:0] word;
    logic [15:0] tag;
    logic [31:0] seq = env.model.snd_nxt_of(Sid);
    longint unsigned record = env.model.sessions[Sid].rec_seq;
    longint taken;
    mz_tick hit = make_tick(Instr, 64'd1);
    mz_event outcome;
    longint written;
    bit ok;
    write_buffer(Offset, pattern(MessageLen, delay + 40));
    word = send_word(delay + 40, tag);
    env.model_ticks = 1'b0;
    written = mz_now();
    fork
      env.host.command({word});
      word_taken(taken);
      begin
        if (delay > 0) env.wait_cycles(delay);
        send_tick(hit);
      end
    join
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
    send_done(tag, "HOST_SEND racing the tick", ok);
    check(outcome != null && outcome.etype == mz_pkg::EVT_FIRED, $sformatf(
          "tick %0d cycles after the HOST_SEND word fired", relative));
    if (outcome != null && outcome.etype == mz_pkg::EVT_FIRED) begin
      logic [31:0] want_seq = fire_first ? seq : seq + 32'(RecordLen);
      longint unsigned want_record = fire_first ? record : record + 1;
      string order = (seq_of(outcome) == seq) ? "ahead of the message" : "behind the message";
      progress($sformatf(
               "tick %0d cycles after the HOST_SEND word: fire at 0x%08x record %0d, %s",
               relative,
               seq_of(
                   outcome
               ),
               record_of(
                   outcome
               ),
               order
               ));
      check(seq_of(outcome) == want_seq && record_of(outcome) == want_record, $sformatf(
            "tick at %0d: fire at 0x%08x record %0d, expected 0x%08x record %0d",
            relative,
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

  task body();
    mz_session_cfg cfg = new(Sid);
    longint lead;
    longint again;
    int ahead = 0;
    int behind = 0;
    cfg.mss = 1448;
    open_tls(cfg, Sid, 3);
    load_order(Tmpl, Sid, Body);
    arm_ok(Trg, Tmpl, Instr, 64'd0, 250, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(400);

    progress("HOST_SEND alone, twice, for the cycle of its last command beat");
    calibrate(lead);
    calibrate(again);
    check(lead > 0 && lead == again, $sformatf(
          "the command beat follows the write start by a fixed %0d cycles (%0d)", lead, again));

    // The tick's last beat is taken two cycles after it is offered on an idle engine
    for (int step = -Span; step <= Span; step++) begin
      int delay = int'(lead) + StartBound + step - 2;
      bit fire_first;
      longint relative;
      race(delay, fire_first, relative);
      if (fire_first) ahead++;
      else behind++;
    end
    check(ahead > 0 && behind > 0, $sformatf(
          "the sweep crossed the boundary: %0d ticks ahead, %0d behind", ahead, behind));

    check_stream(Sid, "racing session");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
