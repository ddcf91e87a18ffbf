// Feed handler model

class mz_tick;
  logic   [31:0] instr;
  logic          side;
  longint        price;
  longint        qty;
  logic   [31:0] feed_seq;
  logic   [31:0] feed_time;
  // Cycle of the accepted last beat
  longint        last_beat_cycle;

  function new(logic [31:0] instr = 0, logic side = 0, longint price = 0, longint qty = 1);
    this.instr = instr;
    this.side = side;
    this.price = price;
    this.qty = qty;
    feed_seq = 0;
    feed_time = 0;
    last_beat_cycle = -1;
  endfunction

  function logic [127:0] beat0();
    mz_pkg::tick_beat0_t beat;
    beat = '0;
    beat.instr = instr;
    beat.side = mz_pkg::side_e'(side);
    beat.price = price;
    return beat;
  endfunction

  function logic [127:0] beat1();
    mz_pkg::tick_beat1_t beat;
    beat = '0;
    beat.qty = qty;
    beat.feed_seq = feed_seq;
    beat.feed_time = feed_time;
    return beat;
  endfunction

  function string describe();
    return $sformatf(
        "tick instr=0x%08x side=%s px=%0d qty=%0d seq=%0d",
        instr,
        side ? "ask" : "bid",
        price,
        qty,
        feed_seq
    );
  endfunction
endclass

// Told of every tick at the cycle its last beat is taken
virtual class mz_tick_observer;
  pure virtual function void tick_accepted(mz_tick tick);
endclass

class mz_feed;
  virtual mz_tb_tick_if vif;
  mailbox #(mz_tick) pending;
  // Accepted ticks, for the model and the latency figures
  mailbox #(mz_tick) accepted;
  mz_tick history[$];
  mz_tick_observer observer;
  logic [31:0] next_seq;
  int ticks_sent;
  bit verbose;

  function new(virtual mz_tb_tick_if vif);
    this.vif = vif;
    pending = new();
    accepted = new();
    next_seq = 1;
    ticks_sent = 0;
    verbose = 1'b0;
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tdata  <= '0;
  endfunction

  // Drive one tick now and return when its last beat is taken
  task send(mz_tick tick);
    logic [127:0] beats[2];
    if (tick.feed_seq == 0) begin
      tick.feed_seq = next_seq;
      next_seq++;
    end
    beats[0] = tick.beat0();
    beats[1] = tick.beat1();
    for (int beat = 0; beat < 2; beat++) begin
      vif.tdata  <= beats[beat];
      vif.tlast  <= (beat == 1);
      vif.tvalid <= 1'b1;
      do @(posedge vif.clk); while (!(vif.tvalid && vif.tready) || vif.rst);
    end
    idle();
    tick.last_beat_cycle = mz_now();
    ticks_sent++;
    history.push_back(tick);
    void'(accepted.try_put(tick));
    if (observer != null) observer.tick_accepted(tick);
    if (verbose) $display("[%0d] feed: %s", tick.last_beat_cycle, tick.describe());
  endtask

  // Drive a lone beat with tlast and return when it is taken
  task send_lone_beat(logic [127:0] data);
    vif.tdata  <= data;
    vif.tlast  <= 1'b1;
    vif.tvalid <= 1'b1;
    do @(posedge vif.clk); while (!(vif.tvalid && vif.tready) || vif.rst);
    idle();
    if (verbose) $display("[%0d] feed: lone beat with tlast", mz_now());
  endtask

  task run();
    idle();
    forever begin
      mz_tick tick;
      pending.get(tick);
      send(tick);
    end
  endtask
endclass
