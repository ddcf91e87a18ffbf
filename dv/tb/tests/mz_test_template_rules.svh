// SUM8 ranges and fires larger than mss

class mz_test_template_rules extends mz_top_test;
  localparam int Sid = 12;
  localparam int Body = 96;
  // A fire goes as one segment even when its payload passes mss
  localparam int Mss = 64;

  function new(mz_tb_env env);
    super.new(env, "template_rules");
  endfunction

  // Load a patch list on template 12 and compare the status with the model's
  task try_load(string what, mz_patch_cfg patches[$], logic [7:0] expected);
    logic [15:0] tag;
    logic [ 7:0] status;
    logic [63:0] detail;
    template_load(12, Sid, order_body(Body, Sid), patches, 0, tag);
    done_status(tag, status, detail);
    progress($sformatf("%s: status 0x%02x", what, status));
    check(status == expected, $sformatf(
          "%s completes with 0x%02x, expected 0x%02x", what, status, expected));
  endtask

  task body();
    mz_session_cfg cfg = new(Sid);
    mz_patch_cfg patches[$];
    cfg.mss = Mss;
    open_session(cfg);

    // Rejected: an empty range, a range over another SUM8, two ranges from one field
    patches = '{mz_patch(40, 3, mz_pkg::PATCH_SUM8, 40)};
    try_load("empty range", patches, mz_pkg::ST_BAD_FIELD);
    patches = '{mz_patch(20, 3, mz_pkg::PATCH_SUM8, 0), mz_patch(60, 3, mz_pkg::PATCH_SUM8, 10)};
    try_load("range over another SUM8 field", patches, mz_pkg::ST_BAD_FIELD);
    patches = '{
        mz_patch(8, 6, mz_pkg::PATCH_BCD_TIME),
        mz_patch(40, 3, mz_pkg::PATCH_SUM8, 9),
        mz_patch(60, 3, mz_pkg::PATCH_SUM8, 11)
    };
    try_load("two ranges that start in one field", patches, mz_pkg::ST_BAD_FIELD);

    // Accepted: a range that starts inside another field, and two ranges side by side
    patches = '{
        mz_patch(8, 6, mz_pkg::PATCH_BCD_TIME),
        mz_patch(20, 4, mz_pkg::PATCH_BIN_CTR, 0),
        mz_patch(40, 3, mz_pkg::PATCH_SUM8, 10),
        mz_patch(Body - 4, 3, mz_pkg::PATCH_SUM8, 43)
    };
    try_load("ranges side by side, one from inside a field", patches, mz_pkg::ST_OK);

    // The accepted template fires as one segment past mss, both sums over the bytes as sent
    arm_ok(1200, 12, 32'h00e1_0012, 64'd0, 2, mz_pkg::SPEC_HEADER, 1'b1, mz_pkg::COND_ANY);
    send_tick(make_tick(32'h00e1_0012, 64'd3));
    send_tick(make_tick(32'h00e1_0012, 64'd4));
    wait_events(mz_pkg::EVT_FIRED, 2, 3000);
    drain();
    check_capture();
  endtask
endclass
