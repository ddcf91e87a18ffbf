// Tick beat 0 with tlast

class mz_test_tick_lone_beat extends mz_top_test;
  localparam int Sid = 5;
  localparam int Tmpl = 21;
  localparam int Trg = 310;
  localparam logic [31:0] Instr = 32'h0000_00f5;
  // A hit on an idle port leaves well within this many cycles
  localparam int FireCycles = 6000;

  function new(mz_tb_env env);
    super.new(env, "tick_lone_beat");
  endfunction

  task expect_fires(int count, string what);
    for (int cycle = 0; cycle < FireCycles && fires_of(Trg) < count; cycle++) env.wait_cycles(1);
    check(fires_of(Trg) == count, $sformatf(
          "%s: trigger %0d fired %0d times, expected %0d", what, Trg, fires_of(Trg), count));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_patch_cfg none[$];
    mz_tick lone;
    logic [15:0] tag;
    open_session(cfg);
    template_load(Tmpl, Sid, order_body(20, Sid), none, 0, tag);
    expect_ok(tag, "TMPL_LOAD of a 20-byte template");
    arm_ok(Trg, Tmpl, Instr, 64'd0, 255, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);

    // Fire once on a whole tick
    progress("first tick");
    send_tick(make_tick(Instr, 64'd100));
    expect_fires(1, "whole tick");

    // Send a lone beat 0 with tlast, then two whole ticks
    progress("lone beat 0 with tlast, then two matching ticks");
    lone = make_tick(32'h0000_00f6, 64'd200);
    env.feed.send_lone_beat(lone.beat0());
    send_tick(make_tick(Instr, 64'd101, 1'b1, 7));
    expect_fires(2, "first tick after the lone beat");
    send_tick(make_tick(Instr, 64'd102, 1'b1, 8));
    expect_fires(3, "second tick after the lone beat");
    check(count_events(mz_pkg::EVT_REFUSED) == 0, $sformatf(
          "no fire refused, saw %0d", count_events(mz_pkg::EVT_REFUSED)));
    drain();
    check(frames_of(Trg) == 3, $sformatf(
          "3 fire frames of trigger %0d, saw %0d", Trg, frames_of(Trg)));
    check_capture();
  endtask
endclass
