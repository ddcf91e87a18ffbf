// MAC receive model

// Told of every frame at the cycle its last beat is sent
virtual class mz_frame_observer;
  pure virtual function void frame_sent(mz_frame frame);
endclass

class mz_mac_rx_source;
  virtual mz_tb_axis_rx_if vif;
  mz_pcap_writer pcap;
  mailbox #(mz_frame) pending;
  // Frames put on the wire, for the reference model
  mailbox #(mz_frame) sent;
  int frames_sent;
  // Frames queued so far; a frame's number is the count before it
  int queued;
  mz_frame history[$];
  mz_frame_observer observer;
  bit verbose;

  function new(virtual mz_tb_axis_rx_if vif, mz_pcap_writer pcap);
    this.vif = vif;
    this.pcap = pcap;
    pending = new();
    sent = new();
    frames_sent = 0;
    queued = 0;
    verbose = 1'b0;
  endfunction

  // Queue a frame, with the error flag on its last beat
  task send(mz_bytes_t data, bit error = 1'b0, bit dropped = 1'b0);
    mz_frame frame = new();
    frame.data = data;
    frame.error = error;
    frame.dropped = dropped;
    frame.index = queued;
    queued++;
    pending.put(frame);
  endtask

  function int backlog();
    return pending.num();
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.tkeep  <= '0;
    vif.tdata  <= '0;
  endfunction

  task run();
    idle();
    forever begin
      mz_frame frame;
      int beats;
      int gap;
      pending.get(frame);
      do @(posedge vif.clk); while (vif.rst);
      beats = (frame.size() + 7) / 8;
      frame.first_beat_cycle = mz_now() + 1;
      for (int beat = 0; beat < beats; beat++) begin
        logic [63:0] data = '0;
        logic [ 7:0] keep = '0;
        for (int lane = 0; lane < 8; lane++) begin
          if (beat * 8 + lane < frame.size()) begin
            data[lane*8+:8] = frame.data[beat*8+lane];
            keep[lane] = 1'b1;
          end
        end
        vif.tdata  <= data;
        vif.tkeep  <= keep;
        vif.tvalid <= 1'b1;
        vif.tlast  <= (beat == beats - 1);
        vif.tuser  <= (beat == beats - 1) && frame.error;
        @(posedge vif.clk);
      end
      idle();
      frame.last_beat_cycle = mz_now() - 1;
      frames_sent++;
      history.push_back(frame);
      if (pcap != null && !frame.error && !frame.dropped)
        pcap.write(frame.data, frame.first_beat_cycle);
      if (verbose)
        $display(
            "[%0d] mac rx: frame of %0d bytes%s",
            frame.last_beat_cycle,
            frame.size(),
            frame.error ? " with error" : ""
        );
      void'(sent.try_put(frame));
      if (observer != null) observer.frame_sent(frame);

      // Keep to the 25 Gb/s line with preamble and gap
      gap = ((frame.size() + 20) * 23 + 124) / 125 - beats;
      repeat (gap > 0 ? gap - 1 : 0) @(posedge vif.clk);
    end
  endtask
endclass
