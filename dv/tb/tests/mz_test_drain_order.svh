// Which CAM entry the drain moves, and where

class mz_test_drain_order extends mz_top_test;
  localparam int Sid = 14;
  localparam int Tmpl = 14;
  localparam logic [31:0] Instr = 32'h00e4_0014;
  localparam int FirstBucket = 1400;
  localparam int FirstCam = 1410;
  localparam int CamTriggers = 3;

  function new(mz_tb_env env);
    super.new(env, "drain_order");
  endfunction

  // ARM with a wait long enough for any drain move before it
  task settled_arm(int trg, bit side, int fires);
    env.wait_cycles(200);
    arm_ok(trg, Tmpl, Instr, 64'd0, fires, mz_pkg::SPEC_HEADER, side, mz_pkg::COND_ANY);
    progress($sformatf("trigger %0d placed at 0x%04x", trg, env.model.place_code(trg)));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    logic [15:0] tag;
    int freed;
    open_session(cfg);
    load_order(Tmpl, Sid, 64);
    env.model.place_settled = 1'b1;

    // Both buckets of the instrument full of bid triggers, three ask triggers in the CAM
    progress("fill both buckets, then the CAM");
    for (int i = 0; i < 2 * mz_pkg::CfgWays; i++) settled_arm(FirstBucket + i, 1'b0, 1);
    for (int i = 0; i < CamTriggers; i++) settled_arm(FirstCam + i, 1'b1, 1);
    for (int i = 0; i < CamTriggers; i++)
      check(env.model.triggers[FirstCam+i].in_cam, $sformatf(
            "trigger %0d sits in the CAM", FirstCam + i));

    // Free a bucket way; the lowest CAM entry moves into it
    freed = FirstBucket + 2 * mz_pkg::CfgWays - 2;
    progress($sformatf("DISARM of trigger %0d frees a way", freed));
    env.wait_cycles(200);
    disarm(freed, tag);
    expect_ok(tag, "DISARM of a bucket trigger");
    check(!env.model.triggers[FirstCam].in_cam, "the model moved the lowest CAM entry");

    // The next ARM finds the buckets full again and takes the CAM entry that was left
    settled_arm(FirstCam + CamTriggers, 1'b1, 1);
    check(
        env.model.triggers[FirstCam+CamTriggers].in_cam &&
              env.model.triggers[FirstCam+CamTriggers].way == 0,
        "the new trigger takes CAM entry 0");

    // One ask tick finds every ask trigger where the drain left it, in arming order
    send_tick(make_tick(Instr, 64'd1));
    wait_events(mz_pkg::EVT_FIRED, CamTriggers + 1, 5000);
    drain();
    check_capture();
  endtask
endclass
