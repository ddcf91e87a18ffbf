// Time of day of a fire that waits behind a host record

class mz_test_ht5_send_time extends mz_top_test;
  localparam int Sid = 28;
  // A fire prepared as it is chosen as the next job reaches the wire within the
  // 12 cycles of the tick-to-wire bound, so its time is at most that old
  localparam int PatchLead = 12;
  // The BCD time field of the order template
  localparam int TimeOffset = 42;

  function new(mz_tb_env env);
    super.new(env, "ht5_send_time");
    watchdog_cycles = 600000;
  endfunction

  function void field_time(mz_bytes_t plain, output int seconds, output int micros);
    int digits[12];
    for (int j = 0; j < 6; j++) begin
      digits[2*j]   = int'(plain[TimeOffset+j] >> 4);
      digits[2*j+1] = int'(plain[TimeOffset+j] & 8'h0f);
    end
    seconds = (10 * digits[0] + digits[1]) * 3600 + (10 * digits[2] + digits[3]) * 60 +
        10 * digits[4] + digits[5];
    micros = 0;
    for (int j = 6; j < 12; j++) micros = 10 * micros + digits[j];
  endfunction

  // Plaintext of a fire's record: the ciphertext XOR the keystream of its record
  function mz_bytes_t record_plain(mz_bytes_t record, longint unsigned rec_seq);
    mz_model_session session = env.model.sessions[Sid];
    mz_bytes_t zeros;
    mz_bytes_t stream;
    mz_bytes_t plain;
    for (int i = 0; i < record.size() - 22; i++) zeros.push_back(8'h00);
    stream = mz_tls_record(session.mode, session.key, session.iv, rec_seq, zeros);
    for (int i = 0; i < zeros.size(); i++) plain.push_back(record[5+i] ^ stream[5+i]);
    return plain;
  endfunction

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_bytes_t message;
    logic [15:0] tag;
    int crossed = 0;
    cfg.ts_on   = 1'b1;
    cfg.rec_seq = 0;
    tls_session(cfg, 6);
    open_session(cfg);
    load_order(170, Sid, 128);
    for (int i = 0; i < 1024; i++) message.push_back(8'(i ^ 8'h3c));
    write_buffer(49152, message);

    for (int attempt = 0; attempt < 12; attempt++) begin
      logic [31:0] instr = 32'h00d70000 + 32'(attempt);
      int trg = 940 + attempt;
      int fired_before = count_events(mz_pkg::EVT_FIRED);
      mz_tick hit;
      arm_ok(trg, 170, instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
      env.wait_cycles(1000 + 97 * attempt);

      // Tick while the 1,046-byte record is on the wire
      host_send(Sid, 49152, 1024, 1'b0, tag);
      for (int i = 0; i < 3000; i++) begin
        if (env.mac_tx.current != null && env.mac_tx.current.data.size() >= 200) break;
        env.wait_cycles(1);
      end
      check(env.mac_tx.current != null, $sformatf("attempt %0d: host record on the wire", attempt));
      hit = make_tick(instr, 64'd1);
      send_tick(hit);
      wait_events(mz_pkg::EVT_FIRED, fired_before + 1, 4000);
      expect_ok(tag, "HOST_SEND");
      env.wait_cycles(100);

      // The field against the time of day of the cycles before the first beat
      foreach (env.scoreboard.fire_frames[f]) begin
        if (env.scoreboard.fire_triggers[f] == trg) begin
          mz_frame frame = env.scoreboard.fire_frames[f];
          mz_segment segment = mz_parse_frame(frame.data);
          longint unsigned rec_seq = 0;
          int seconds;
          int micros;
          int low_seconds;
          int low_micros;
          int high_seconds;
          int high_micros;
          foreach (env.host.event_log[e]) begin
            mz_event item = env.host.event_log[e];
            if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg)
              rec_seq = item.beats[0][127:64];
          end
          field_time(record_plain(segment.payload, rec_seq), seconds, micros);
          env.model.time_of_day(env.ptp_at(frame.first_beat_cycle - PatchLead), low_seconds,
                                low_micros);
          env.model.time_of_day(env.ptp_at(frame.first_beat_cycle), high_seconds, high_micros);
          begin
            int tick_seconds;
            int tick_micros;
            env.model.time_of_day(env.ptp_at(hit.last_beat_cycle), tick_seconds, tick_micros);
            if (tick_micros != high_micros) crossed++;
          end
          progress($sformatf(
                   "attempt %0d: fire %0d cycles after the tick, send_time %0d.%06d, first beat %0d.%06d",
                   attempt,
                   frame.first_beat_cycle - hit.last_beat_cycle,
                   seconds,
                   micros,
                   high_seconds,
                   high_micros
                   ));
          check(frame.first_beat_cycle - hit.last_beat_cycle > 40,
                "the fire waited behind the host record");
          check(
              (seconds == low_seconds && micros == low_micros) ||
                (seconds == high_seconds && micros == high_micros),
              $sformatf(
              "attempt %0d: send_time within %0d cycles of the first beat", attempt, PatchLead));
        end
      end
    end
    progress($sformatf(
             "%0d attempts with a microsecond boundary between tick and first beat", crossed));
    check(crossed > 0, "an attempt with the time of day changing between tick and first beat");
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
