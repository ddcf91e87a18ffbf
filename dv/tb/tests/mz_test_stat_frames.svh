// Frame counters against the frames seen on the wire, aborts included

class mz_test_stat_frames extends mz_test_late_abort;
  localparam logic [11:0] RegTxFrames = 12'h100;
  localparam logic [11:0] RegTxAborts = 12'h104;

  function new(mz_tb_env env);
    super.new(env);
    name = "stat_frames";
  endfunction

  task body();
    int tx_frames;
    int tx_aborts;

    // Run the late window sweep, which ends frames both ways
    super.body();
    drain();

    // Compare the counters with the wire
    read_stat(RegTxFrames, tx_frames);
    read_stat(RegTxAborts, tx_aborts);
    progress($sformatf(
             "TX_FRAMES %0d, TX_ABORTS %0d, wire %0d whole and %0d aborted",
             tx_frames,
             tx_aborts,
             env.mac_tx.whole_frames,
             env.mac_tx.aborted_frames
             ));
    check(env.mac_tx.aborted_frames > 0, "the sweep ended at least one frame with the abort flag");
    check(tx_frames == env.mac_tx.whole_frames, $sformatf(
          "TX_FRAMES %0d counts the %0d frames that left whole", tx_frames, env.mac_tx.whole_frames
          ));
    check(tx_aborts == env.mac_tx.aborted_frames, $sformatf(
          "TX_ABORTS %0d counts the %0d aborted frames", tx_aborts, env.mac_tx.aborted_frames));
  endtask
endclass
