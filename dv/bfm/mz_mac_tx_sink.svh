// MAC transmit model

// Holds tready before chosen beats of a frame; beat counts from 0 in the frame
virtual class mz_tx_hold;
  pure virtual function bit hold(int beat);
endclass

class mz_mac_tx_sink;
  virtual mz_tb_axis_tx_if vif;
  mz_pcap_writer pcap;

  // Completed frames, whole and aborted, in wire order
  mailbox #(mz_frame) frames;
  mz_frame history[$];

  // Line pacing at 25 Gb/s against 64 bits at 575 MHz
  // One cycle earns 125 units and one byte costs 23, so a cycle carries 125/23 bytes.
  localparam int CycleCredit = 125;
  localparam int ByteCost = 23;
  localparam int FrameOverheadBytes = 20;
  bit pace_enable;
  int credit;

  // Random backpressure, percent of cycles held, drawn from the test's seed
  int stall_percent;
  mz_prng prng;
  // Backpressure on chosen beats, when set
  mz_tx_hold hold_policy;

  int whole_frames;
  int aborted_frames;
  bit verbose;

  mz_frame current;
  bit valid_seen;

  function new(virtual mz_tb_axis_tx_if vif, mz_pcap_writer pcap);
    this.vif = vif;
    this.pcap = pcap;
    frames = new();
    pace_enable = 1'b1;
    stall_percent = 0;
    prng = new(1);
    credit = 0;
    whole_frames = 0;
    aborted_frames = 0;
    verbose = 1'b0;
    current = null;
    valid_seen = 1'b0;
  endfunction

  function void close_frame(bit aborted, string cause, longint cycle);
    current.aborted = aborted;
    current.abort_cause = cause;
    current.last_beat_cycle = cycle;
    current.index = whole_frames + aborted_frames;
    if (aborted) aborted_frames++;
    else begin
      whole_frames++;
      if (pcap != null) pcap.write(current.data, current.first_beat_cycle);
    end
    if (verbose)
      $display(
          "[%0d] mac tx: frame %0d of %0d bytes %s",
          cycle,
          current.index,
          current.size(),
          aborted ? {"aborted (", cause, ")"} : "whole"
      );
    history.push_back(current);
    void'(frames.try_put(current));
    current = null;
    valid_seen = 1'b0;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      longint cycle;
      bit next_ready;
      @(posedge vif.clk);
      cycle = mz_now();

      // Cut a frame in flight on reset
      if (vif.rst) begin
        if (current != null) close_frame(1'b1, "reset", cycle);
        valid_seen = 1'b0;
        credit = 0;
        vif.tready <= 1'b0;
        continue;
      end

      // Note the first cycle a frame is offered
      if (vif.tvalid && current == null && !valid_seen) begin
        valid_seen = 1'b1;
        current = new();
        current.first_valid_cycle = cycle;
      end

      // Take a beat
      if (vif.tvalid && vif.tready) begin
        int count = 0;
        if (current == null) begin
          current = new();
          current.first_valid_cycle = cycle;
        end
        if (current.first_beat_cycle < 0) current.first_beat_cycle = cycle;
        for (int lane = 0; lane < 8; lane++) begin
          if (vif.tkeep[lane]) begin
            current.data.push_back(vif.tdata[lane*8+:8]);
            count++;
          end
        end
        credit -= count * ByteCost;
        if (vif.tlast) begin
          credit -= FrameOverheadBytes * ByteCost;
          close_frame(vif.tuser, vif.tuser ? "tuser" : "", cycle);
        end
      end

      // Earn line credit, capped at one beat so idle time never bursts
      credit += CycleCredit;
      if (credit > 8 * ByteCost) credit = 8 * ByteCost;
      next_ready = pace_enable ? (credit > 0) : 1'b1;
      if (prng.chance(stall_percent)) next_ready = 1'b0;
      if (hold_policy != null && hold_policy.hold((current == null) ? 0 : current.size() / 8))
        next_ready = 1'b0;
      vif.tready <= next_ready;
    end
  endtask
endclass
