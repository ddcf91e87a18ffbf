// Helpers of the TLS host-send tests

typedef mz_event mz_event_q[$];

// Holds the start of every frame while closed
class mz_start_gate extends mz_tx_hold;
  bit closed;

  function new();
    closed = 1'b0;
  endfunction

  function bit hold(int beat);
    return closed && beat == 0;
  endfunction
endclass

virtual class mz_tls_send_test extends mz_recovery_test;
  function new(mz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // TLS session with the keys of a generated session, installed and checked
  task open_tls(mz_session_cfg cfg, int index, longint unsigned first_record);
    cfg.rec_seq = first_record;
    tls_session(cfg, index);
    open_session(cfg);
  endtask

  // Wait for a send's completion; ok is 0 when it did not complete with OK
  task send_done(logic [15:0] tag, string what, output bit ok, input int limit = 20000);
    mz_event done;
    mz_pkg::status_e status;
    wait_done(tag, done, limit);
    ok = done != null && done.beats[0][47:40] == mz_pkg::ST_OK;
    if (done == null) begin
      check(1'b0, $sformatf("%s completed", what));
      return;
    end
    status = mz_pkg::status_e'(done.beats[0][47:40]);
    check(ok, $sformatf("%s completed with %s", what, status.name()));
  endtask

  // First whole data frame of a session at a sequence number, or null after the limit
  task wait_frame_at(int sid, logic [31:0] seq, longint after, output mz_frame frame,
                     input int limit = 5000);
    frame = null;
    for (int i = 0; i < limit && frame == null; i++) begin
      mz_frame_q found = frames_at(sid, seq, after);
      if (found.size() > 0) frame = found[0];
      else env.wait_cycles(1);
    end
  endtask

  // First frame offered on the port after a cycle, whole or not
  task wait_offer(longint after, output mz_frame frame, input int limit = 5000);
    frame = null;
    for (int i = 0; i < limit && frame == null; i++) begin
      if (env.mac_tx.current != null && env.mac_tx.current.first_beat_cycle > after)
        frame = env.mac_tx.current;
      else env.wait_cycles(1);
    end
  endtask

  // FIRED events of a trigger, oldest first
  function mz_event_q fired_events(int trg);
    mz_event_q found;
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype == mz_pkg::EVT_FIRED && int'(item.beats[0][35:24]) == trg)
        found.push_back(item);
    end
    return found;
  endfunction

  // Tick that hits, and wait for the outcome of one trigger
  task fire_once(logic [31:0] instr, int trg, output mz_event outcome, input int limit = 5000);
    mz_tick hit = make_tick(instr, 64'd1);
    longint start = mz_now();
    send_tick(hit);
    wait_outcome(trg, start, outcome, limit);
  endtask

  // Record and sequence number of a FIRED event
  function longint unsigned record_of(mz_event item);
    return item.beats[0][127:64];
  endfunction

  function logic [31:0] seq_of(mz_event item);
    return item.beats[1][111:80];
  endfunction
endclass
