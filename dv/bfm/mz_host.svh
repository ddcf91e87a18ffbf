// Host model

class mz_event;
  mz_pkg::evt_type_e etype;
  logic [127:0] beats[$];
  logic [15:0] last_keep;
  longint cycle;
  // Payload or frame that follows an RX or RX_RAW head beat
  mz_bytes_t payload;

  function logic [7:0] beat_count();
    return beats[0][15:8];
  endfunction

  function string describe();
    string text;
    case (etype)
      mz_pkg::EVT_DONE: begin
        mz_pkg::evt_done_t done = beats[0];
        text = $sformatf(
            "DONE tag=%0d op=%s status=%s detail=0x%016x",
            done.tag,
            done.opcode.name(),
            done.status.name(),
            done.detail
        );
      end
      mz_pkg::EVT_FIRED: begin
        mz_pkg::evt_fired_b0_t head = beats[0];
        mz_pkg::evt_fired_b1_t tail = (beats.size() > 1) ? beats[1] : '0;
        text = $sformatf(
            "FIRED trg=%0d sid=%0d tmpl=%0d seq=0x%08x rec=%0d len=%0d t=0x%020x",
            head.trg,
            head.sid,
            head.tmpl,
            tail.seq,
            head.rec,
            tail.len,
            tail.time_first_beat
        );
      end
      mz_pkg::EVT_REFUSED: begin
        mz_pkg::evt_refused_t refused = beats[0];
        text = $sformatf(
            "REFUSED trg=%0d sid=%0d tmpl=%0d reason=%s",
            refused.trg,
            refused.sid,
            refused.tmpl,
            refused.reason.name()
        );
      end
      mz_pkg::EVT_RX, mz_pkg::EVT_RX_RAW: begin
        mz_pkg::evt_rx_t rx = beats[0];
        text = $sformatf(
            "%s sid=%0d len=%0d seq=0x%08x flags=0x%02x",
            etype.name(),
            rx.sid,
            rx.len,
            rx.seq,
            rx.flags
        );
      end
      mz_pkg::EVT_HANDBACK: begin
        mz_pkg::evt_handback_b0_t head = beats[0];
        mz_pkg::evt_handback_b1_t tail = (beats.size() > 1) ? beats[1] : '0;
        text = $sformatf(
            "HANDBACK sid=%0d reason=%s snd_nxt=0x%08x snd_una=0x%08x rcv_nxt=0x%08x rec=%0d partial=%0d",
            head.sid,
            head.reason.name(),
            head.snd_nxt,
            head.snd_una,
            head.rcv_nxt,
            tail.rec_seq,
            tail.partial_bytes
        );
      end
      default: text = $sformatf("event type 0x%02x", beats[0][7:0]);
    endcase
    return text;
  endfunction
endclass

class mz_host;
  virtual mz_tb_axil_if lite;
  virtual mz_tb_axi_host_if win;
  virtual mz_tb_evt_if evt;

  semaphore lite_lock;
  semaphore write_lock;
  semaphore read_lock;

  mailbox #(mz_event) events;
  mz_event event_log[$];
  // Percent of cycles the event stream is held
  int evt_stall_percent;
  // Event stream stalls come from the test's seed
  mz_prng prng;
  bit evt_stop;
  logic [15:0] next_tag;
  int lite_timeout;
  bit verbose;

  function new(virtual mz_tb_axil_if lite, virtual mz_tb_axi_host_if win, virtual mz_tb_evt_if evt);
    this.lite = lite;
    this.win = win;
    this.evt = evt;
    lite_lock = new(1);
    write_lock = new(1);
    read_lock = new(1);
    events = new();
    evt_stall_percent = 0;
    prng = new(3);
    evt_stop = 1'b0;
    next_tag = 16'd1;
    lite_timeout = 2000;
    verbose = 1'b0;
  endfunction

  function void idle();
    lite.awvalid <= 1'b0;
    lite.awaddr <= '0;
    lite.wvalid <= 1'b0;
    lite.wdata <= '0;
    lite.wstrb <= '0;
    lite.bready <= 1'b0;
    lite.arvalid <= 1'b0;
    lite.araddr <= '0;
    lite.rready <= 1'b0;
    win.awvalid <= 1'b0;
    win.awid <= '0;
    win.awaddr <= '0;
    win.awlen <= '0;
    win.awsize <= 3'd4;
    win.awburst <= 2'b01;
    win.wvalid <= 1'b0;
    win.wdata <= '0;
    win.wstrb <= '0;
    win.wlast <= 1'b0;
    win.bready <= 1'b0;
    win.arvalid <= 1'b0;
    win.arid <= '0;
    win.araddr <= '0;
    win.arlen <= '0;
    win.arsize <= 3'd4;
    win.arburst <= 2'b01;
    win.rready <= 1'b0;
    evt.tready <= 1'b0;
  endfunction

  function logic [15:0] take_tag();
    logic [15:0] tag = next_tag;
    next_tag = (next_tag == 16'hffff) ? 16'd1 : next_tag + 16'd1;
    return tag;
  endfunction

  // Register write
  task write_reg(logic [11:0] addr, logic [31:0] data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int cycles = 0;
    lite_lock.get();
    lite.awaddr  <= addr;
    lite.awvalid <= 1'b1;
    lite.wdata   <= data;
    lite.wstrb   <= 4'hf;
    lite.wvalid  <= 1'b1;
    lite.bready  <= 1'b1;
    forever begin
      @(posedge lite.clk);
      cycles++;
      if (lite.awvalid && lite.awready) begin
        aw_done = 1'b1;
        lite.awvalid <= 1'b0;
      end
      if (lite.wvalid && lite.wready) begin
        w_done = 1'b1;
        lite.wvalid <= 1'b0;
      end
      if (lite.bvalid && lite.bready) begin
        if (!aw_done || !w_done) $error("register B response before its request at 0x%03x", addr);
        if (lite.bresp != 2'b00) $error("register write 0x%03x answered 0x%0x", addr, lite.bresp);
        break;
      end
      if (cycles > lite_timeout) begin
        $error("register write 0x%03x not answered in %0d cycles", addr, lite_timeout);
        break;
      end
    end
    lite.bready  <= 1'b0;
    lite.awvalid <= 1'b0;
    lite.wvalid  <= 1'b0;
    lite_lock.put();
    if (verbose) $display("[%0d] host: reg 0x%03x <= 0x%08x", mz_now(), addr, data);
  endtask

  // Register read
  task read_reg(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int cycles = 0;
    lite_lock.get();
    lite.araddr  <= addr;
    lite.arvalid <= 1'b1;
    lite.rready  <= 1'b1;
    data = '0;
    resp = 2'b11;
    forever begin
      @(posedge lite.clk);
      cycles++;
      if (lite.arvalid && lite.arready) lite.arvalid <= 1'b0;
      if (lite.rvalid && lite.rready) begin
        data = lite.rdata;
        resp = lite.rresp;
        break;
      end
      if (cycles > lite_timeout) begin
        $error("register read 0x%03x not answered in %0d cycles", addr, lite_timeout);
        break;
      end
    end
    lite.rready  <= 1'b0;
    lite.arvalid <= 1'b0;
    lite_lock.put();
  endtask

  // Burst write into the command window
  task write_window(logic [19:0] addr, logic [127:0] data[$], logic [15:0] strb[$],
                    output logic [1:0] resp);
    int beats = data.size();
    int cycles = 0;
    int sent = 0;
    bit aw_done = 1'b0;
    write_lock.get();
    win.awid <= 4'(addr[7:4]);
    win.awaddr <= addr;
    win.awlen <= 8'(beats - 1);
    win.awsize <= 3'd4;
    win.awburst <= 2'b01;
    win.awvalid <= 1'b1;
    win.wdata <= data[0];
    win.wstrb <= strb[0];
    win.wlast <= (beats == 1);
    win.wvalid <= 1'b1;
    win.bready <= 1'b1;
    resp = 2'b11;
    forever begin
      @(posedge win.clk);
      cycles++;
      if (win.awvalid && win.awready) begin
        aw_done = 1'b1;
        win.awvalid <= 1'b0;
      end
      if (win.wvalid && win.wready) begin
        sent++;
        if (sent == beats) win.wvalid <= 1'b0;
        else begin
          win.wdata <= data[sent];
          win.wstrb <= strb[sent];
          win.wlast <= (sent == beats - 1);
        end
      end
      if (win.bvalid && win.bready) begin
        if (sent != beats || !aw_done) $error("command window B response before the last beat");
        resp = win.bresp;
        break;
      end
      if (cycles > 20000) begin
        $error("command window write at 0x%05x not answered", addr);
        break;
      end
    end
    win.bready  <= 1'b0;
    win.awvalid <= 1'b0;
    win.wvalid  <= 1'b0;
    write_lock.put();
  endtask

  // Append a command to the queue
  task command(logic [127:0] words[$]);
    logic [15:0] strb [$];
    logic [ 1:0] resp;
    foreach (words[i]) strb.push_back(16'hffff);
    write_window(20'h00000, words, strb, resp);
    if (resp != 2'b00) $error("command write answered 0x%0x", resp);
    if (verbose)
      $display(
          "[%0d] host: command op=0x%02x tag=%0d words=%0d",
          mz_now(),
          words[0][7:0],
          words[0][31:16],
          words.size()
      );
  endtask

  // Host transmit buffer write, split at 4 KiB and aligned to 16 bytes
  task write_buffer(int offset, mz_bytes_t bytes);
    int position = 0;
    while (position < bytes.size()) begin
      int address = offset + position;
      int base = address & ~15;
      int room = 4096 - (base & 4095);
      logic [127:0] data[$];
      logic [15:0] strb[$];
      logic [1:0] resp;
      int line = base;
      while (position < bytes.size() && line < base + room && data.size() < 256) begin
        logic [127:0] word = '0;
        logic [ 15:0] mask = '0;
        for (int lane = 0; lane < 16; lane++) begin
          if (line + lane >= offset + position && position < bytes.size() &&
              line + lane == offset + position) begin
            word[lane*8+:8] = bytes[position];
            mask[lane] = 1'b1;
            position++;
          end
        end
        data.push_back(word);
        strb.push_back(mask);
        line += 16;
      end
      write_window(20'h10000 + 20'(base), data, strb, resp);
      if (resp != 2'b00) $error("buffer write at %0d answered 0x%0x", base, resp);
    end
  endtask

  // Host transmit buffer read
  task read_buffer(int offset, int count, output mz_bytes_t bytes);
    int base = offset & ~15;
    int beats = (offset + count - base + 15) / 16;
    int taken = 0;
    int cycles = 0;
    bytes.delete();
    read_lock.get();
    win.arid <= 4'd1;
    win.araddr <= 20'h10000 + 20'(base);
    win.arlen <= 8'(beats - 1);
    win.arsize <= 3'd4;
    win.arburst <= 2'b01;
    win.arvalid <= 1'b1;
    win.rready <= 1'b1;
    forever begin
      @(posedge win.clk);
      cycles++;
      if (win.arvalid && win.arready) win.arvalid <= 1'b0;
      if (win.rvalid && win.rready) begin
        for (int lane = 0; lane < 16; lane++) begin
          int address = base + taken * 16 + lane;
          if (address >= offset && address < offset + count) bytes.push_back(win.rdata[lane*8+:8]);
        end
        taken++;
        if (win.rresp != 2'b00) $error("buffer read answered 0x%0x", win.rresp);
        if (win.rlast != (taken == beats))
          $error("buffer read rlast at beat %0d of %0d", taken, beats);
        if (taken == beats) break;
      end
      if (cycles > 20000) begin
        $error("buffer read at %0d not answered", offset);
        break;
      end
    end
    win.rready  <= 1'b0;
    win.arvalid <= 1'b0;
    read_lock.put();
  endtask

  // Event reader
  task run_events();
    mz_event current = null;
    evt.tready <= 1'b0;
    forever begin
      @(posedge evt.clk);
      if (evt.rst) begin
        current = null;
        evt.tready <= 1'b0;
        continue;
      end
      if (evt.tvalid && evt.tready) begin
        if (current == null) begin
          current = new();
          current.etype = mz_pkg::evt_type_e'(evt.tdata[7:0]);
          current.cycle = mz_now();
        end
        current.beats.push_back(evt.tdata);
        current.last_keep = evt.tkeep;
        if (evt.tlast) begin
          finish_event(current);
          current = null;
        end
      end
      evt.tready <= !evt_stop && !prng.chance(evt_stall_percent);
    end
  endtask

  function void finish_event(mz_event item);
    // Unpack inline payload after the RX head beat
    if (item.etype == mz_pkg::EVT_RX || item.etype == mz_pkg::EVT_RX_RAW) begin
      mz_pkg::evt_rx_t head = item.beats[0];
      for (int beat = 1; beat < item.beats.size(); beat++) begin
        for (int lane = 0; lane < 16; lane++) begin
          if (item.payload.size() < head.len) item.payload.push_back(item.beats[beat][lane*8+:8]);
        end
      end
      if (item.payload.size() != head.len)
        $error("RX event carries %0d bytes for length %0d", item.payload.size(), head.len);
    end
    if (verbose) $display("[%0d] host: event %s", item.cycle, item.describe());
    event_log.push_back(item);
    void'(events.try_put(item));
  endfunction
endclass
