// Forty hits of one tick on two sessions

class mz_test_full_tick extends mz_top_test;
  // Two sessions keep each below its 32 segment descriptors
  localparam int Sid = 15;
  localparam int Tmpl = 15;
  localparam int FirstTrg = 1500;
  localparam int Hits = 40;
  localparam logic [31:0] Instr = 32'h00e5_0015;

  function new(mz_tb_env env);
    super.new(env, "full_tick");
  endfunction

  task body();
    mz_session_cfg first = new(Sid);
    mz_session_cfg second = new(Sid + 1);
    logic [31:0] last_seq[2];
    int order = 0;
    open_session(first);
    open_session(second);
    load_order(Tmpl, Sid, 64);
    load_order(Tmpl + 1, Sid + 1, 64);

    // Every bucket way and CAM entry of the instrument
    progress($sformatf("arming %0d triggers on one instrument", Hits));
    for (int i = 0; i < Hits; i++)
      arm_ok(FirstTrg + i, Tmpl + i % 2, Instr, 64'd0, 1, mz_pkg::SPEC_HEADER, 1'b1,
             mz_pkg::COND_ANY);

    // Hits wait in the hit queue for the port; none is refused for room
    send_tick(make_tick(Instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, Hits, 20000);
    check(count_events(mz_pkg::EVT_REFUSED) == 0, $sformatf(
          "no hit refused, saw %0d REFUSED", count_events(mz_pkg::EVT_REFUSED)));

    // The frames leave in arming order
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      if (item.etype != mz_pkg::EVT_FIRED) continue;
      check(int'(item.beats[0][35:24]) == FirstTrg + order, $sformatf(
            "FIRED %0d is trigger %0d, expected %0d", order, item.beats[0][35:24], FirstTrg + order
            ));
      if (order > 1)
        check($signed(item.beats[1][111:80] - last_seq[order%2]) > 0,
              "sequence numbers rise in order");
      last_seq[order%2] = item.beats[1][111:80];
      order++;
    end
    drain();
    check_capture();
  endtask
endclass
