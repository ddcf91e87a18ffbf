// Hits around the step of the time-of-day microsecond

class mz_test_tod_step extends mz_top_test;
  localparam longint DayMicros = 64'd86400000000;
  localparam int FirstPhase = -3;
  localparam int LastPhase = 14;
  // Cycle at which the PTP second, and with TOD_OFFSET the day, ends. Setup takes about
  // 7,000 cycles. The testbench's PTP time is one straight line, which the FIRED time check
  // reads back, so the day can end only once in a run.
  localparam longint DayEnd = 20000;

  longint worst;
  int fields_old;
  int fields_new;

  function new(mz_tb_env env);
    super.new(env, "tod_step");
    watchdog_cycles = 600000;
    worst = -1;
    fields_old = 0;
    fields_new = 0;
    env.model.ptp_start_ns = 64'd1000000000 - DayEnd * env.model.period_ps / 1000;
  endfunction

  function longint micros_of_day(longint cycle);
    logic [79:0] ptp = env.ptp_at(cycle);
    longint seconds = (longint'(ptp[79:32]) + longint'(env.model.tod_offset)) % 86400;
    if (seconds < 0) seconds += 86400;
    return seconds * 1000000 + longint'(ptp[31:0] / 1000);
  endfunction

  // First cycle after a given one in which the microsecond of ptp_time changes
  function longint next_step(longint after);
    longint cycle = after + 1;
    while (env.ptp_at(cycle) [31:0] / 1000 == env.ptp_at(cycle - 1) [31:0] / 1000) cycle++;
    return cycle;
  endfunction

  // Packed BCD HH MM SS and six microsecond digits as microseconds of the day, or -1
  function longint bcd_field(mz_bytes_t bytes, int offset);
    longint digits[12];
    for (int i = 0; i < 6; i++) begin
      digits[2*i]   = longint'(bytes[offset+i] >> 4);
      digits[2*i+1] = longint'(bytes[offset+i] & 8'h0f);
    end
    foreach (digits[i]) if (digits[i] > 9) return -1;
    return ((digits[0] * 10 + digits[1]) * 3600 + (digits[2] * 10 + digits[3]) * 60 +
            digits[4] * 10 + digits[5]) * 1000000 + digits[6] * 100000 + digits[7] * 10000 +
        digits[8] * 1000 + digits[9] * 100 + digits[10] * 10 + digits[11];
  endfunction

  // One tick whose last beat lands a number of cycles before a microsecond step
  task hit_at_phase(logic [31:0] instr, int trg, int sid, bit plain, longint step, int phase,
                    string where);
    mz_tick hit = make_tick(instr, 64'd1);
    longint latency;
    longint real_phase;
    while (mz_now() < step - phase - 2) env.wait_cycles(1);
    send_tick(hit);
    real_phase = step - hit.last_beat_cycle;
    env.wait_cycles(300);
    latency = latency_since(hit, sid);
    check(real_phase == phase, $sformatf(
          "tick %0d cycles before the step, saw %0d", phase, real_phase));
    check(latency >= 0, $sformatf("trigger %0d fired", trg));
    if (latency > worst) worst = latency;

    // The field lies between the times of day of the tick's last beat and the first beat.
    // A TLS field is ciphertext here, so only the scoreboard's model comparison covers it.
    if (plain && latency >= 0) begin
      mz_frame frame;
      mz_segment segment;
      longint low = micros_of_day(hit.last_beat_cycle);
      longint high = micros_of_day(hit.last_beat_cycle + latency);
      longint field;
      foreach (env.mac_tx.history[i])
      if (env.mac_tx.history[i].first_valid_cycle == hit.last_beat_cycle + latency)
        frame = env.mac_tx.history[i];
      segment = mz_parse_frame(frame.data);
      field   = bcd_field(segment.payload, 42);
      check(
          field >= 0 && (field - low + DayMicros) % DayMicros <= (high - low + DayMicros) % DayMicros,
          $sformatf(
          "BCD time %0d us of the day between %0d and %0d (%s, phase %0d)",
          field,
          low,
          high,
          where,
          phase
          ));
      if (low != high && field == low) fields_old++;
      else if (low != high) fields_new++;
      progress($sformatf(
               "%s, phase %0d: tick to wire %0d cycles, time field %s",
               where,
               phase,
               latency,
               (low == high) ? "with no step in the window" :
                   (field == low) ? "before the step" : "after the step"
               ));
    end else progress($sformatf("%s, phase %0d: tick to wire %0d cycles", where, phase, latency));
  endtask

  task body();
    mz_session_cfg plain = new(34);
    mz_session_cfg secure = new(35);
    logic [31:0] plain_instr = 32'h00e80000;
    logic [31:0] secure_instr = 32'h00e80100;
    open_session(plain);
    secure.rec_seq = 0;
    tls_session(secure, 7);
    open_session(secure);
    load_order(174, 34, 128);
    load_order(175, 35, 128);
    arm_ok(950, 174, plain_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    arm_ok(951, 175, secure_instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    env.wait_cycles(2000);

    // A plain hit whose time field is patched in the cycle in which the day ends. The
    // microsecond sweep below shows that a plain fire takes its time one cycle after the
    // tick's last beat.
    begin
      logic [79:0] before_end = env.ptp_at(DayEnd - 1);
      longint offset = (86399 - longint'(before_end[79:32] % 86400) + 86400) % 86400;
      write_reg(12'h018, 32'(offset));
      check(mz_now() < DayEnd - 100, $sformatf("setup ends before cycle %0d", DayEnd - 100));
      progress("tick at the end of the day");
      hit_at_phase(plain_instr, 950, 34, 1'b1, DayEnd, 1, "plain, end of day");
    end

    // Every phase at an ordinary microsecond step, a step apart
    progress("ticks around microsecond steps");
    for (int target = 0; target < 2; target++) begin
      for (int phase = FirstPhase; phase <= LastPhase; phase++) begin
        longint step = next_step(mz_now() + 600);
        hit_at_phase((target == 0) ? plain_instr : secure_instr, 950 + target, 34 + target,
                     target == 0, step, phase, (target == 0) ? "plain" : "TLS");
      end
    end

    progress($sformatf(
             "%0d plain fields with a step in the window took the time before it, %0d after",
             fields_old,
             fields_new
             ));
    if (worst >= 0) $display("FIGURE tod_step_tick_to_wire_cycles %0d cycles limit 12", worst);
    // The tick-to-wire target of the guide, The fire path
    check(worst >= 0 && worst <= 12, $sformatf("tick to wire %0d cycles against 12", worst));
    drain();
    check_capture();
    check_records(1'b1);
  endtask
endclass
