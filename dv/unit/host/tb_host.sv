// Host unit testbench

module tb_host;
  import mz_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned CmdqWords = 64;
  localparam int unsigned EvtDepth = 512;
  localparam int unsigned EvtReserve = 2 * (MaxHitsPerTick + 8);
  localparam int unsigned HbufWords = CfgHostBufBytes / 16;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  logic clk;
  logic rst;
  logic init_done;
  logic units_init_done;
  logic irq;
  logic [StampW-1:0] stamp_next;

  mz_axil_if axil ();
  mz_axi_if #(
      .AddrW(AxiAddrW),
      .DataW(AxiDataW),
      .IdW  (AxiIdW)
  ) axi ();
  mz_axis_if #(
      .DataW(EvtDataW),
      .UserW(1)
  ) evt_out ();
  mz_cfg_if cfg ();
  mz_stat_if stat ();
  mz_stat_if stat_in ();
  mz_cmd_if cmd_trig ();
  mz_cmd_if cmd_tmpl ();
  mz_cmd_if cmd_sess ();
  mz_done_if done_trig ();
  mz_done_if done_tmpl ();
  mz_done_if done_sess ();
  mz_evt_if evt_sess ();
  mz_rxevt_if rxevt ();
  mz_hbuf_rd_if hbuf_tmpl ();
  mz_hbuf_rd_if hbuf_txb ();

  mz_host dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .units_init_done(units_init_done),
      .axil(axil),
      .axi(axi),
      .evt_out(evt_out),
      .irq(irq),
      .cfg(cfg),
      .stat_in(stat_in),
      .stamp_next(stamp_next),
      .cmd_trig(cmd_trig),
      .cmd_tmpl(cmd_tmpl),
      .cmd_sess(cmd_sess),
      .done_trig(done_trig),
      .done_tmpl(done_tmpl),
      .done_sess(done_sess),
      .evt_sess(evt_sess),
      .rxevt(rxevt),
      .hbuf_tmpl(hbuf_tmpl),
      .hbuf_txb(hbuf_txb)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;
  // Bumped by a reset so that work begun before it is dropped
  int epoch = 0;
  logic [StatCount-1:0] tb_inc;

  always @(posedge clk) cycle <= cycle + 1;

  // Fold the unit's own statistics back in, as the top level does
  assign stat_in.inc = tb_inc | stat.inc;

  function automatic void fail(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  initial begin
    #(2 * WatchdogCycles);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobes = 4'hf);
    int waited = 0;
    axil.awaddr  <= addr;
    axil.awvalid <= 1'b1;
    axil.wdata   <= data;
    axil.wstrb   <= strobes;
    axil.wvalid  <= 1'b1;
    axil.bready  <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!axil.awready && waited < 1000);
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    do begin
      axil.bready <= 1'b1;
      @(posedge clk);
      waited++;
    end while (!(axil.bvalid && axil.bready) && waited < 1000);
    if (waited >= 1000) fail($sformatf("register write 0x%03x not answered", addr));
    else if (axil.bresp != Okay)
      fail($sformatf("register write 0x%03x answered %0d", addr, axil.bresp));
    axil.bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    int waited = 0;
    axil.araddr  <= addr;
    axil.arvalid <= 1'b1;
    axil.rready  <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!axil.arready && waited < 1000);
    axil.arvalid <= 1'b0;
    do begin
      axil.rready <= 1'b1;
      @(posedge clk);
      waited++;
    end while (!(axil.rvalid && axil.rready) && waited < 1000);
    if (waited >= 1000) fail($sformatf("register read 0x%03x not answered", addr));
    else if (axil.rresp != Okay)
      fail($sformatf("register read 0x%03x answered %0d", addr, axil.rresp));
    data = axil.rdata;
    axil.rready <= 1'b0;
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) begin
      fail($sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", what, addr, value, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Command window master
  // ---------------------------------------------------------------------------

  int w_gap_percent = 0;
  int r_stall_percent = 0;
  int b_stall_percent = 0;
  logic [3:0] next_id = '0;

  task automatic window_write(input logic [19:0] addr, input logic [127:0] data[$],
                              input logic [15:0] strb[$], input logic [1:0] burst,
                              output logic [1:0] resp, input logic [2:0] size = 3'd4,
                              input int length_error = 0);
    int sent = 0;
    int waited = 0;
    logic [3:0] id = next_id;
    next_id = next_id + 4'd1;
    axi.awid <= id;
    axi.awaddr <= addr;
    axi.awlen <= 8'(data.size() - 1 + length_error);
    axi.awsize <= size;
    axi.awburst <= burst;
    axi.awvalid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!axi.awready && waited < 5000 && !rst);
    axi.awvalid <= 1'b0;
    while (sent < data.size() && waited < 20000 && !rst) begin
      if ($urandom_range(99) < w_gap_percent) begin
        axi.wvalid <= 1'b0;
        @(posedge clk);
        waited++;
        continue;
      end
      axi.wdata  <= data[sent];
      axi.wstrb  <= strb[sent];
      axi.wlast  <= (sent == data.size() - 1);
      axi.wvalid <= 1'b1;
      do begin
        @(posedge clk);
        waited++;
      end while (!axi.wready && waited < 20000 && !rst);
      sent++;
    end
    axi.wvalid <= 1'b0;
    axi.wlast  <= 1'b0;
    resp = 2'b11;
    do begin
      axi.bready <= ($urandom_range(99) >= b_stall_percent);
      @(posedge clk);
      waited++;
    end while (!(axi.bvalid && axi.bready) && waited < 30000 && !rst);
    axi.bready <= 1'b0;
    if (rst) return;
    if (waited >= 30000) fail($sformatf("window write at 0x%05x not answered", addr));
    else if (axi.bid != id) fail($sformatf("window write B id %0d, expected %0d", axi.bid, id));
    resp = axi.bresp;
    axi.bready <= 1'b0;
  endtask

  task automatic window_read(input logic [19:0] addr, input int beats, input logic [1:0] burst,
                             output logic [127:0] data[$], output logic [1:0] resp[$],
                             input logic [2:0] size = 3'd4);
    int taken = 0;
    int waited = 0;
    logic [3:0] id = next_id;
    next_id = next_id + 4'd1;
    data.delete();
    resp.delete();
    axi.arid <= id;
    axi.araddr <= addr;
    axi.arlen <= 8'(beats - 1);
    axi.arsize <= size;
    axi.arburst <= burst;
    axi.arvalid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!axi.arready && waited < 5000);
    axi.arvalid <= 1'b0;
    while (taken < beats && waited < 20000) begin
      axi.rready <= ($urandom_range(99) >= r_stall_percent);
      @(posedge clk);
      waited++;
      if (axi.rvalid && axi.rready) begin
        if (axi.rid != id) fail($sformatf("window read R id %0d, expected %0d", axi.rid, id));
        if (axi.rlast != (taken == beats - 1)) fail($sformatf("rlast wrong on beat %0d", taken));
        data.push_back(axi.rdata);
        resp.push_back(axi.rresp);
        taken++;
      end
    end
    axi.rready <= 1'b0;
    if (taken < beats)
      fail($sformatf("window read at 0x%05x gave %0d of %0d beats", addr, taken, beats));
  endtask

  // ---------------------------------------------------------------------------
  // Command model: routing and length rules of the command set
  // ---------------------------------------------------------------------------

  typedef enum int {
    TO_TRIG = 0,
    TO_TMPL = 1,
    TO_SESS = 2,
    TO_HOST = 3
  } target_e;

  typedef struct {
    logic [127:0] words[$];
    target_e target;
    status_e status;
    logic [63:0] detail;
    tag_t tag;
    opcode_e opcode;
  } command_t;

  function automatic int expected_words(input logic [127:0] head_word);
    cmd_head_t head = head_word;
    cmd_tmpl_load_t load = head_word;
    case (head.opcode)
      OP_SESS_INSTALL: return 8;
      OP_ARM, OP_MODIFY: return 2;
      OP_TMPL_LOAD: begin
        if (load.npatch > 8) return -1;
        return 1 + (int'(load.npatch) + 3) / 4;
      end
      OP_NOP: return 1;
      default: return 1;
    endcase
  endfunction

  function automatic void classify(ref command_t command);
    cmd_head_t head = command.words[0];
    int need = expected_words(command.words[0]);
    bit known;
    bit length_ok;
    known = head.opcode inside {OP_NOP, OP_SESS_INSTALL, OP_SESS_HANDBACK, OP_TMPL_LOAD, OP_ARM,
                                OP_DISARM, OP_MODIFY, OP_HOST_SEND, OP_RAW_SEND, OP_CTR_SET};
    if (need < 0) length_ok = head.words >= 1 && head.words <= 3;
    else length_ok = head.words == need;
    command.tag = head.tag;
    command.opcode = head.opcode;
    if (!known) begin
      command.target = TO_HOST;
      command.status = ST_BAD_OPCODE;
      command.detail = '0;
    end else if (!length_ok) begin
      command.target = TO_HOST;
      command.status = ST_BAD_LENGTH;
      command.detail = '0;
    end else if (head.opcode == OP_NOP) begin
      command.target = TO_HOST;
      command.status = ST_OK;
      command.detail = '0;
    end else begin
      case (head.opcode)
        OP_ARM, OP_DISARM, OP_MODIFY: command.target = TO_TRIG;
        OP_TMPL_LOAD, OP_CTR_SET: command.target = TO_TMPL;
        default: command.target = TO_SESS;
      endcase
    end
  endfunction

  // Words a head takes from the queue
  function automatic int consumed(input logic [127:0] head_word);
    cmd_head_t head = head_word;
    return (head.words == 0) ? 1 : int'(head.words);
  endfunction

  tag_t next_tag = 16'd1;

  function automatic command_t random_command(input int kind_weight_bad);
    command_t command;
    cmd_head_t head;
    cmd_tmpl_load_t load;
    opcode_e ops[10] = '{
        OP_NOP,
        OP_SESS_INSTALL,
        OP_SESS_HANDBACK,
        OP_TMPL_LOAD,
        OP_ARM,
        OP_DISARM,
        OP_MODIFY,
        OP_HOST_SEND,
        OP_RAW_SEND,
        OP_CTR_SET
    };
    int need;
    int count;
    head = {$urandom(), $urandom(), $urandom(), $urandom()};
    if ($urandom_range(99) < kind_weight_bad / 2)
      head.opcode = opcode_e'(8'($urandom_range(10, 255)));
    else head.opcode = ops[$urandom_range(9)];
    head.tag = next_tag;
    next_tag = next_tag + 16'd1;
    load = head;
    if (head.opcode == OP_TMPL_LOAD) begin
      load.npatch = 4'($urandom_range(0, 10));
      head = load;
    end
    need = expected_words(head);
    if (need < 0) count = $urandom_range(1, 3);
    else count = need;
    head.words = 8'(count);
    if ($urandom_range(99) < kind_weight_bad) begin
      case ($urandom_range(
          2
      ))
        0: head.words = 8'd0;
        1: head.words = 8'($urandom_range(9, 40));
        default: head.words = 8'($urandom_range(1, 8));
      endcase
    end
    command.words.push_back(head);
    for (int i = 1; i < consumed(head); i++) begin
      command.words.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    classify(command);
    if (command.target != TO_HOST) begin
      command.status = ($urandom_range(3) == 0) ? status_e'(8'($urandom_range(1, 15))) : ST_OK;
      command.detail = {$urandom(), $urandom()};
    end
    return command;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit models: take commands with random stalls, complete them in order
  // ---------------------------------------------------------------------------

  command_t expect_dispatch[$];
  command_t expect_done[$];
  command_t unit_queue[3][$];
  int outstanding[3] = '{0, 0, 0};
  int cmd_stall_percent = 30;
  int done_delay_max = 12;
  int dispatched_count = 0;

  task automatic check_dispatch(input int unit, input logic [CmdMaxWords-1:0][127:0] words,
                                input logic [3:0] nwords);
    command_t expected;
    if (expect_dispatch.size() == 0) begin
      fail($sformatf("unit %0d got a command nobody sent", unit));
      return;
    end
    expected = expect_dispatch.pop_front();
    dispatched_count++;
    if (int'(expected.target) != unit) begin
      fail($sformatf("tag %0d went to unit %0d, expected %0d", expected.tag, unit, expected.target
           ));
    end
    if (int'(nwords) != expected.words.size()) begin
      fail($sformatf(
           "tag %0d carries %0d words, expected %0d", expected.tag, nwords, expected.words.size()));
    end
    for (int i = 0; i < CmdMaxWords; i++) begin
      logic [127:0] want = (i < expected.words.size()) ? expected.words[i] : '0;
      if (words[i] !== want) fail($sformatf("tag %0d word %0d differs", expected.tag, i));
    end
    for (int other = 0; other < 3; other++) begin
      if (other != unit && outstanding[other] != 0) begin
        fail($sformatf(
             "tag %0d dispatched to unit %0d while unit %0d owes %0d completions",
             expected.tag,
             unit,
             other,
             outstanding[other]
             ));
      end
    end
    outstanding[unit]++;
    unit_queue[unit].push_back(expected);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      cmd_trig.ready <= 1'b0;
      cmd_tmpl.ready <= 1'b0;
      cmd_sess.ready <= 1'b0;
    end else begin
      if (cmd_trig.valid && cmd_trig.ready) check_dispatch(0, cmd_trig.words, cmd_trig.nwords);
      if (cmd_tmpl.valid && cmd_tmpl.ready) check_dispatch(1, cmd_tmpl.words, cmd_tmpl.nwords);
      if (cmd_sess.valid && cmd_sess.ready) check_dispatch(2, cmd_sess.words, cmd_sess.nwords);
      cmd_trig.ready <= ($urandom_range(99) >= cmd_stall_percent);
      cmd_tmpl.ready <= ($urandom_range(99) >= cmd_stall_percent);
      cmd_sess.ready <= ($urandom_range(99) >= cmd_stall_percent);
    end
  end

  task automatic complete_loop(input int unit);
    forever begin
      command_t command;
      int taken_epoch;
      wait (unit_queue[unit].size() != 0);
      command = unit_queue[unit].pop_front();
      taken_epoch = epoch;
      wait_cycles($urandom_range(1, done_delay_max));
      if (taken_epoch != epoch || rst) continue;
      case (unit)
        0: begin
          done_trig.valid <= 1'b1;
          done_trig.tag <= command.tag;
          done_trig.opcode <= command.opcode;
          done_trig.status <= command.status;
          done_trig.detail <= command.detail;
          do @(posedge clk); while (!done_trig.ready && !rst && taken_epoch == epoch);
          done_trig.valid <= 1'b0;
        end
        1: begin
          done_tmpl.valid <= 1'b1;
          done_tmpl.tag <= command.tag;
          done_tmpl.opcode <= command.opcode;
          done_tmpl.status <= command.status;
          done_tmpl.detail <= command.detail;
          do @(posedge clk); while (!done_tmpl.ready && !rst && taken_epoch == epoch);
          done_tmpl.valid <= 1'b0;
        end
        default: begin
          done_sess.valid <= 1'b1;
          done_sess.tag <= command.tag;
          done_sess.opcode <= command.opcode;
          done_sess.status <= command.status;
          done_sess.detail <= command.detail;
          do @(posedge clk); while (!done_sess.ready && !rst && taken_epoch == epoch);
          done_sess.valid <= 1'b0;
        end
      endcase
      if (taken_epoch == epoch) outstanding[unit]--;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [127:0] beats[$];
    logic [15:0] last_keep;
    bit fire;
  } event_t;

  event_t sess_pending[$];
  event_t rx_pending[$];
  event_t expect_sess[$];
  event_t expect_rx[$];
  int source_gap_percent = 20;

  function automatic event_t make_sess_event(input bit fire);
    event_t item;
    logic [127:0] beat = {$urandom(), $urandom(), $urandom(), $urandom()};
    bit two = fire ? ($urandom_range(1) == 1) : ($urandom_range(1) == 1);
    beat[7:0]  = fire ? (two ? EVT_FIRED : EVT_REFUSED) : EVT_HANDBACK;
    beat[15:8] = two ? 8'd2 : 8'd1;
    item.beats.push_back(beat);
    if (two) item.beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    item.last_keep = '1;
    item.fire = fire;
    return item;
  endfunction

  function automatic event_t make_rx_event(input int length);
    event_t item;
    evt_rx_t head = {$urandom(), $urandom(), $urandom(), $urandom()};
    int payload_beats = (length + 15) / 16;
    head.etype = ($urandom_range(1) == 1) ? EVT_RX : EVT_RX_RAW;
    head.len   = 16'(length);
    head.beats = 8'(1 + payload_beats);
    item.beats.push_back(head);
    for (int i = 0; i < payload_beats; i++) begin
      item.beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    item.last_keep = (length % 16 == 0 || payload_beats == 0) ? 16'hffff :
        16'((17'd1 << (length % 16)) - 1);
    item.fire = 1'b0;
    return item;
  endfunction

  // Valid drops only in a cycle with nothing to offer, never in the step
  // that raises it again
  task automatic sess_source();
    forever begin
      event_t item;
      if (rst || sess_pending.size() == 0 || $urandom_range(99) < source_gap_percent) begin
        evt_sess.valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      item = sess_pending.pop_front();
      expect_sess.push_back(item);
      evt_sess.valid <= 1'b1;
      evt_sess.beats[0] <= item.beats[0];
      evt_sess.beats[1] <= (item.beats.size() > 1) ? item.beats[1] : '0;
      evt_sess.two_beats <= (item.beats.size() > 1);
      evt_sess.fire <= item.fire;
      do @(posedge clk); while (!evt_sess.ready && !rst);
    end
  endtask

  task automatic rx_source();
    forever begin
      event_t item;
      if (rst || rx_pending.size() == 0) begin
        rxevt.tvalid <= 1'b0;
        @(posedge clk);
        continue;
      end
      item = rx_pending.pop_front();
      expect_rx.push_back(item);
      for (int i = 0; i < item.beats.size(); i++) begin
        while (i > 0 && $urandom_range(
            99
        ) < source_gap_percent) begin
          rxevt.tvalid <= 1'b0;
          @(posedge clk);
        end
        rxevt.tvalid <= 1'b1;
        rxevt.tdata  <= item.beats[i];
        rxevt.tkeep  <= (i == item.beats.size() - 1) ? item.last_keep : 16'hffff;
        rxevt.tlast  <= (i == item.beats.size() - 1);
        do @(posedge clk); while (!rxevt.tready && !rst);
        if (rst) break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event stream reader and checker
  // ---------------------------------------------------------------------------

  int evt_stall_percent = 20;
  bit evt_hold = 1'b0;
  int events_seen = 0;
  int done_seen = 0;
  logic [127:0] current[$];
  logic [15:0] current_keep[$];

  function automatic void compare_event(input event_t expected, input string source);
    if (expected.beats.size() != current.size()) begin
      fail($sformatf(
           "%s event of %0d beats, expected %0d", source, current.size(), expected.beats.size()));
      return;
    end
    for (int i = 0; i < current.size(); i++) begin
      logic [15:0] keep = (i == current.size() - 1) ? expected.last_keep : 16'hffff;
      if (current[i] !== expected.beats[i]) fail($sformatf("%s event beat %0d differs", source, i));
      if (current_keep[i] !== keep)
        fail($sformatf("%s event beat %0d tkeep 0x%04x", source, i, current_keep[i]));
    end
  endfunction

  function automatic void finish_event();
    logic [7:0] etype = current[0][7:0];
    events_seen++;
    case (etype)
      EVT_DONE: begin
        evt_done_t done = current[0];
        command_t  expected;
        done_seen++;
        if (current.size() != 1) fail("DONE event longer than one beat");
        if (expect_done.size() == 0) begin
          fail($sformatf("unexpected DONE tag %0d", done.tag));
          return;
        end
        expected = expect_done.pop_front();
        if (done.tag !== expected.tag || done.opcode !== expected.opcode
            || done.status !== expected.status || done.detail !== expected.detail
            || done.beats !== 8'd1 || done.reserved !== '0) begin
          fail($sformatf(
               "DONE tag %0d op 0x%02x status %0d, expected tag %0d op 0x%02x status %0d",
               done.tag,
               done.opcode,
               done.status,
               expected.tag,
               expected.opcode,
               expected.status
               ));
        end
        if (current_keep[0] !== 16'hffff) fail("DONE event tkeep not all ones");
      end
      EVT_RX, EVT_RX_RAW: begin
        if (expect_rx.size() == 0) fail("unexpected RX event");
        else compare_event(expect_rx.pop_front(), "RX");
      end
      default: begin
        if (expect_sess.size() == 0) fail($sformatf("unexpected event type 0x%02x", etype));
        else compare_event(expect_sess.pop_front(), "session");
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      evt_out.tready <= 1'b0;
      current.delete();
      current_keep.delete();
    end else begin
      if (evt_out.tvalid && evt_out.tready) begin
        current.push_back(evt_out.tdata);
        current_keep.push_back(evt_out.tkeep);
        if (evt_out.tlast) begin
          finish_event();
          current.delete();
          current_keep.delete();
        end
      end
      evt_out.tready <= !evt_hold && ($urandom_range(99) >= evt_stall_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer readers
  // ---------------------------------------------------------------------------

  logic [7:0] hbuf_model[CfgHostBufBytes];
  bit readers_on = 1'b0;
  int reader_reads[2] = '{0, 0};

  function automatic logic [127:0] model_word(input int index);
    logic [127:0] word;
    for (int lane = 0; lane < 16; lane++) word[lane*8+:8] = hbuf_model[index*16+lane];
    return word;
  endfunction

  // Each reader keeps its own queue of granted addresses and checks the data
  // exactly HbufReadLatency cycles later
  task automatic reader(input int which);
    int due  [$];
    int addrs[$];
    forever begin
      @(posedge clk);
      if (which == 0) begin
        if (hbuf_txb.req && hbuf_txb.gnt) begin
          addrs.push_back(int'(hbuf_txb.addr));
          due.push_back(int'(cycle) + HbufReadLatency);
        end
        if (hbuf_txb.rvalid) begin
          if (due.size() == 0 || due[0] != int'(cycle)) fail("txb read data at the wrong cycle");
          else if (hbuf_txb.rdata !== model_word(addrs[0])) fail("txb read data differs");
          if (due.size() != 0) begin
            void'(due.pop_front());
            void'(addrs.pop_front());
          end
          reader_reads[0]++;
        end
        hbuf_txb.req  <= readers_on && ($urandom_range(99) < 40);
        hbuf_txb.addr <= 12'($urandom_range(HbufWords - 1));
      end else begin
        if (hbuf_tmpl.req && hbuf_tmpl.gnt) begin
          addrs.push_back(int'(hbuf_tmpl.addr));
          due.push_back(int'(cycle) + HbufReadLatency);
        end
        if (hbuf_tmpl.rvalid) begin
          if (due.size() == 0 || due[0] != int'(cycle)) fail("tmpl read data at the wrong cycle");
          else if (hbuf_tmpl.rdata !== model_word(addrs[0])) fail("tmpl read data differs");
          if (due.size() != 0) begin
            void'(due.pop_front());
            void'(addrs.pop_front());
          end
          reader_reads[1]++;
        end
        // Hold a refused request, as a reader must
        if (!(hbuf_tmpl.req && !hbuf_tmpl.gnt)) begin
          hbuf_tmpl.req  <= readers_on && ($urandom_range(99) < 40);
          hbuf_tmpl.addr <= 12'($urandom_range(HbufWords - 1));
        end
      end
      if (due.size() != 0 && int'(cycle) > due[0]) begin
        fail($sformatf("reader %0d lost a read", which));
        void'(due.pop_front());
        void'(addrs.pop_front());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] expected_config;
    $display("[%0d] registers: reset values", cycle);
    expected_config = {16'(CfgTriggers / 8), 8'(CfgTemplates / 8), 8'(CfgSessions)};
    reg_expect(REG_ID, MzIdValue, "ID");
    reg_expect(REG_CONFIG, expected_config, "CONFIG");
    reg_expect(REG_CTRL, 32'h0, "CTRL");
    reg_expect(REG_STATUS, 32'h3, "STATUS");
    reg_expect(REG_KILL_LO, 32'h0, "KILL_LO");
    reg_expect(REG_KILL_HI, 32'h0, "KILL_HI");
    reg_expect(REG_TOD_OFFSET, 32'h0, "TOD_OFFSET");
    reg_expect(REG_TIMER_TICK, 32'd575, "TIMER_TICK");
    reg_expect(REG_RTO_INIT, 32'd1_000_000, "RTO_INIT");
    reg_expect(REG_RTO_MIN, 32'd200_000, "RTO_MIN");
    reg_expect(REG_RTO_MAX, 32'd60_000_000, "RTO_MAX");
    reg_expect(REG_RETRY_LIMIT, 32'd8, "RETRY_LIMIT");
    reg_expect(REG_DELACK, 32'd40_000, "DELACK");
    reg_expect(REG_KEEPALIVE_IDLE, 32'h0, "KEEPALIVE_IDLE");
    reg_expect(REG_KEEPALIVE_INTVL, 32'd1_000_000, "KEEPALIVE_INTVL");
    reg_expect(REG_KEEPALIVE_PROBES, 32'd5, "KEEPALIVE_PROBES");
    reg_expect(REG_PERSIST, 32'd200_000, "PERSIST");
    reg_expect(REG_FIRE_WAIT_LIMIT, 32'd2000, "FIRE_WAIT_LIMIT");
    reg_expect(REG_HANDBACK_DRAIN_LIMIT, 32'd100_000, "HANDBACK_DRAIN_LIMIT");
    reg_expect(REG_TS_SHIFT, 32'd20, "TS_SHIFT");
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    reg_expect(REG_CMDQ_SPACE, CmdqWords, "CMDQ_SPACE");
    reg_expect(REG_STAMP_NEXT, 32'(stamp_next), "STAMP_NEXT");
    reg_expect(12'h01c, 32'h0, "unmapped 0x01c");
    reg_expect(12'h0f0, 32'h0, "unmapped 0x0f0");
    reg_expect(12'hffc, 32'h0, "unmapped 0xffc");

    $display("[%0d] registers: write, strobes and read back", cycle);
    reg_write(REG_CTRL, 32'h2);
    reg_write(REG_KILL_LO, 32'hdead_beef);
    reg_write(REG_KILL_HI, 32'h1234_5678);
    reg_write(REG_KILL_HI, 32'haaaa_aaaa, 4'b0100);
    reg_write(REG_TOD_OFFSET, 32'hffff_fff0);
    reg_write(REG_TIMER_TICK, 32'hffff_0100);
    reg_write(REG_RTO_INIT, 32'd123);
    reg_write(REG_RTO_MIN, 32'd45);
    reg_write(REG_RTO_MAX, 32'd6789);
    reg_write(REG_RETRY_LIMIT, 32'h0000_0103);
    reg_write(REG_DELACK, 32'd777);
    reg_write(REG_KEEPALIVE_IDLE, 32'd1000);
    reg_write(REG_KEEPALIVE_INTVL, 32'd2000);
    reg_write(REG_KEEPALIVE_PROBES, 32'd3);
    reg_write(REG_PERSIST, 32'd4000);
    reg_write(REG_FIRE_WAIT_LIMIT, 32'd50);
    reg_write(REG_HANDBACK_DRAIN_LIMIT, 32'd60);
    reg_write(REG_TS_SHIFT, 32'd7);
    reg_write(REG_ID, 32'h0);
    reg_write(REG_CONFIG, 32'h0);
    reg_write(REG_CMDQ_SPACE, 32'h0);
    reg_write(12'h01c, 32'hffff_ffff);
    reg_expect(REG_CTRL, 32'h2, "CTRL");
    reg_expect(REG_KILL_LO, 32'hdead_beef, "KILL_LO");
    reg_expect(REG_KILL_HI, 32'h12aa_5678, "KILL_HI after a one-byte write");
    reg_expect(REG_TOD_OFFSET, 32'hffff_fff0, "TOD_OFFSET");
    reg_expect(REG_TIMER_TICK, 32'h0000_0100, "TIMER_TICK");
    reg_expect(REG_RETRY_LIMIT, 32'h3, "RETRY_LIMIT");
    reg_expect(REG_ID, MzIdValue, "ID after a write");
    reg_expect(REG_CONFIG, expected_config, "CONFIG after a write");
    reg_expect(REG_CMDQ_SPACE, CmdqWords, "CMDQ_SPACE after a write");
    reg_expect(12'h01c, 32'h0, "unmapped 0x01c after a write");
    if (cfg.enable !== 1'b0 || cfg.kill_all !== 1'b1) fail("cfg enable or kill_all wrong");
    if (cfg.kill_sess !== CfgSessions'({32'h12aa_5678, 32'hdead_beef})) fail("cfg kill_sess wrong");
    if (cfg.tod_offset !== -32'sd16) fail("cfg tod_offset wrong");
    if (cfg.timer_tick !== 16'h0100 || cfg.rto_init !== 32'd123 || cfg.rto_min !== 32'd45
        || cfg.rto_max !== 32'd6789 || cfg.retry_limit !== 8'd3 || cfg.delack !== 16'd777
        || cfg.keepalive_idle !== 32'd1000 || cfg.keepalive_intvl !== 32'd2000
        || cfg.keepalive_probes !== 8'd3 || cfg.persist !== 32'd4000
        || cfg.fire_wait_limit !== 16'd50 || cfg.handback_drain_limit !== 32'd60
        || cfg.ts_shift !== 32'd7 || cfg.ready !== 1'b1) begin
      fail("cfg outputs do not follow the registers");
    end
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_KILL_LO, 32'h0);
    reg_write(REG_KILL_HI, 32'h0);

    $display("[%0d] registers: statistics counters", cycle);
    begin
      int counts[StatCount];
      foreach (counts[i]) counts[i] = 0;
      for (int n = 0; n < 300; n++) begin
        logic [StatCount-1:0] pulse = StatCount'($urandom());
        pulse[STAT_CMD_ERRORS] = 1'b0;
        pulse[STAT_EVENTS] = 1'b0;
        tb_inc <= pulse;
        foreach (counts[i]) counts[i] += pulse[i];
        @(posedge clk);
      end
      tb_inc <= '0;
      @(posedge clk);
      for (int i = 0; i < StatCount; i++) begin
        if (i != STAT_CMD_ERRORS && i != STAT_EVENTS) begin
          reg_expect(REG_STAT_BASE + 12'(4 * i), 32'(counts[i]), $sformatf("statistic %0d", i));
        end
      end
    end

    $display("[%0d] registers: interrupts", cycle);
    reg_write(REG_IRQ_ENABLE, 32'hf);
    stat_in.ddr_error <= 1'b1;
    @(posedge clk);
    stat_in.ddr_error <= 1'b0;
    wait_cycles(3);
    reg_expect(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after a DDR error");
    if (irq !== 1'b1) fail("irq not raised for an enabled cause");
    reg_write(REG_IRQ_ENABLE, 32'hb);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq raised for a disabled cause");
    stat_in.rx_drop <= 1'b1;
    @(posedge clk);
    stat_in.rx_drop <= 1'b0;
    wait_cycles(3);
    if (irq !== 1'b1) fail("irq not raised for an RX drop");
    reg_write(REG_IRQ_STATUS, 32'h8);
    reg_expect(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after clearing the RX drop");
    reg_write(REG_IRQ_STATUS, 32'hf);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing all");
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq still raised after clearing");
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Write a list of commands as bursts of random length and type
  task automatic send_commands(input command_t commands[$]);
    logic [127:0] flat[$];
    int position = 0;
    foreach (commands[i]) begin
      expect_done.push_back(commands[i]);
      if (commands[i].target != TO_HOST) expect_dispatch.push_back(commands[i]);
      foreach (commands[i].words[w]) flat.push_back(commands[i].words[w]);
    end
    while (position < flat.size() && !rst) begin
      logic [127:0] data[$];
      logic [15:0] strb[$];
      logic [1:0] resp;
      int beats = $urandom_range(1, 24);
      logic [1:0] burst = ($urandom_range(1) == 1) ? 2'b01 : 2'b00;
      logic [19:0] addr = 20'($urandom_range(0, 16'hffff)) & 20'hffff0;
      if (burst == 2'b01) addr = addr & 20'h0fc00;
      for (int i = 0; i < beats && position < flat.size(); i++) begin
        data.push_back(flat[position]);
        strb.push_back(16'hffff);
        position++;
      end
      window_write(addr, data, strb, burst, resp);
      if (rst) break;
      if (resp != Okay) fail($sformatf("command write answered %0d", resp));
    end
  endtask

  task automatic wait_commands_done(input int limit);
    int waited = 0;
    while ((expect_done.size() != 0 || expect_dispatch.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "%0d completions and %0d dispatches still missing",
           expect_done.size(),
           expect_dispatch.size()
           ));
      expect_done.delete();
      expect_dispatch.delete();
    end
  endtask

  task automatic test_commands(input int count, input int bad_percent);
    command_t commands[$];
    int errors_expected = 0;
    logic [31:0] errors_before;
    logic [31:0] errors_after;
    reg_read(REG_STAT_BASE + 12'(4 * STAT_CMD_ERRORS), errors_before);
    $display("[%0d] commands: %0d commands, %0d%% malformed", cycle, count, bad_percent);
    for (int i = 0; i < count; i++) begin
      command_t command = random_command(bad_percent);
      if (command.status != ST_OK) errors_expected++;
      commands.push_back(command);
    end
    send_commands(commands);
    wait_commands_done(20000);
    reg_read(REG_STAT_BASE + 12'(4 * STAT_CMD_ERRORS), errors_after);
    if (errors_after - errors_before != 32'(errors_expected)) begin
      fail($sformatf(
           "CMD_ERRORS rose by %0d, expected %0d", errors_after - errors_before, errors_expected));
    end
    $display("[%0d] commands: done, %0d dispatched so far, %0d errors", cycle, dispatched_count,
             errors_expected);
  endtask

  // The queue fills, stalls the window and never drops a word
  task automatic test_queue_full();
    command_t commands[$];
    logic [31:0] space;
    $display("[%0d] commands: queue full with the units stalled", cycle);
    cmd_stall_percent = 100;
    for (int i = 0; i < 90; i++) begin
      command_t command;
      do
      command = random_command(0);
      while (command.words.size() != 2 || command.target == TO_HOST);
      commands.push_back(command);
    end
    fork
      send_commands(commands);
      begin
        wait_cycles(600);
        reg_read(REG_CMDQ_SPACE, space);
        if (space != 0) fail($sformatf("CMDQ_SPACE %0d with the queue full", space));
        reg_expect(REG_STATUS, 32'h1, "STATUS with commands waiting");
        cmd_stall_percent = 30;
      end
    join
    wait_commands_done(20000);
    reg_expect(REG_CMDQ_SPACE, CmdqWords, "CMDQ_SPACE after draining");
    reg_expect(REG_STATUS, 32'h3, "STATUS after draining");
  endtask

  // Host transmit buffer through the window
  task automatic buffer_write(input int offset, input int length);
    int base = offset & ~15;
    int beats = (offset + length - base + 15) / 16;
    logic [127:0] data[$];
    logic [15:0] strb[$];
    logic [1:0] resp;
    for (int b = 0; b < beats; b++) begin
      logic [127:0] word = {$urandom(), $urandom(), $urandom(), $urandom()};
      logic [ 15:0] mask = '0;
      for (int lane = 0; lane < 16; lane++) begin
        int address = base + b * 16 + lane;
        if (address >= offset && address < offset + length) mask[lane] = ($urandom_range(9) != 0);
        if (mask[lane]) hbuf_model[address] = word[lane*8+:8];
      end
      data.push_back(word);
      strb.push_back(mask);
    end
    window_write(WinHbufBase + 20'(base), data, strb, 2'b01, resp);
    if (resp != Okay) fail($sformatf("buffer write at %0d answered %0d", base, resp));
  endtask

  task automatic buffer_check(input int word, input int beats);
    logic [127:0] data[$];
    logic [  1:0] resp[$];
    window_read(WinHbufBase + 20'(word * 16), beats, 2'b01, data, resp);
    foreach (data[i]) begin
      if (resp[i] != Okay) fail($sformatf("buffer read word %0d answered %0d", word + i, resp[i]));
      if (data[i] !== model_word(word + i)) fail($sformatf("buffer word %0d differs", word + i));
    end
  endtask

  task automatic test_buffer();
    logic [127:0] data [$];
    logic [ 15:0] strb [$];
    logic [  1:0] resp;
    logic [  1:0] resps[$];
    $display("[%0d] buffer: fill with whole words", cycle);
    for (int word = 0; word < HbufWords; word += 256) begin
      data.delete();
      strb.delete();
      for (int i = 0; i < 256; i++) begin
        logic [127:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
        data.push_back(value);
        strb.push_back(16'hffff);
        for (int lane = 0; lane < 16; lane++) hbuf_model[(word+i)*16+lane] = value[lane*8+:8];
      end
      window_write(WinHbufBase + 20'(word * 16), data, strb, 2'b01, resp);
      if (resp != Okay) fail("buffer fill answered an error");
    end

    $display("[%0d] buffer: byte strobes and read back", cycle);
    for (int n = 0; n < 40; n++) begin
      int length = $urandom_range(1, 700);
      int offset = $urandom_range(0, CfgHostBufBytes - length);
      buffer_write(offset, length);
      buffer_check(offset / 16, (offset % 16 + length + 15) / 16);
    end

    $display("[%0d] buffer: fixed burst of partial words", cycle);
    data.delete();
    strb.delete();
    for (int i = 0; i < 16; i++) begin
      logic [127:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
      data.push_back(value);
      strb.push_back(16'(1 << i));
      hbuf_model[32*16+i] = value[i*8+:8];
    end
    window_write(WinHbufBase + 20'(32 * 16), data, strb, 2'b00, resp);
    if (resp != Okay) fail("fixed buffer burst answered an error");
    buffer_check(32, 1);

    $display("[%0d] buffer: errors", cycle);
    data.delete();
    strb.delete();
    data.push_back('1);
    strb.push_back(16'hffff);
    data.push_back('1);
    strb.push_back(16'hffff);
    window_write(WinHbufBase + 20'(CfgHostBufBytes - 16), data, strb, 2'b01, resp);
    if (resp != Slverr) fail("write past the buffer end not answered SLVERR");
    for (int lane = 0; lane < 16; lane++) hbuf_model[CfgHostBufBytes-16+lane] = 8'hff;
    buffer_check(HbufWords - 1, 1);
    window_write(20'h20000, data, strb, 2'b01, resp);
    if (resp != Slverr) fail("write outside the window not answered SLVERR");
    window_write(WinHbufBase, data, strb, 2'b10, resp);
    if (resp != Slverr) fail("wrapping burst not answered SLVERR");
    window_write(WinHbufBase, data, strb, 2'b01, resp, 3'd3);
    if (resp != Slverr) fail("narrow burst not answered SLVERR");
    window_write(WinHbufBase, data, strb, 2'b01, resp, 3'd4, 1);
    if (resp != Slverr) fail("burst ending before its length not answered SLVERR");
    for (int lane = 0; lane < 32; lane++) hbuf_model[lane] = 8'hff;
    buffer_check(0, 2);
    window_write(WinHbufBase, data, strb, 2'b01, resp, 3'd4, -1);
    if (resp != Slverr) fail("burst running past its length not answered SLVERR");
    buffer_check(0, 2);
    window_read(20'h00100, 3, 2'b01, data, resps);
    foreach (resps[i]) if (resps[i] != Slverr) fail("command queue read not answered SLVERR");
    window_read(WinHbufBase + 20'(CfgHostBufBytes - 32), 4, 2'b01, data, resps);
    if (resps.size() == 4) begin
      if (resps[0] != Okay || resps[1] != Okay || resps[2] != Slverr || resps[3] != Slverr) begin
        fail("read across the buffer end answered wrongly");
      end
      if (data[1] !== model_word(HbufWords - 1)) fail("last buffer word differs");
    end
    reg_expect(REG_CMDQ_SPACE, CmdqWords, "CMDQ_SPACE after buffer traffic");

    $display("[%0d] buffer: datapath readers with window reads", cycle);
    readers_on = 1'b1;
    r_stall_percent = 30;
    for (int n = 0; n < 30; n++) begin
      int beats = $urandom_range(1, 64);
      buffer_check($urandom_range(0, HbufWords - beats), beats);
    end
    readers_on = 1'b0;
    r_stall_percent = 0;
    wait_cycles(8);
    if (reader_reads[0] < 100 || reader_reads[1] < 50) begin
      fail($sformatf("readers got %0d and %0d reads", reader_reads[0], reader_reads[1]));
    end
  endtask

  // Writes at full rate: one beat per cycle without gaps
  task automatic test_write_rate();
    logic [127:0] data[$];
    logic [15:0] strb[$];
    logic [1:0] resp;
    longint start;
    longint took;
    $display("[%0d] window: write rate", cycle);
    w_gap_percent = 0;
    for (int i = 0; i < 256; i++) begin
      logic [127:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
      data.push_back(value);
      strb.push_back(16'hffff);
      for (int lane = 0; lane < 16; lane++) hbuf_model[(256+i)*16+lane] = value[lane*8+:8];
    end
    start = cycle;
    window_write(WinHbufBase + 20'(256 * 16), data, strb, 2'b01, resp);
    took = cycle - start;
    $display("FIGURE host_window_write_cycles_256 %0d cycles limit 270", took);
    if (took > 270) fail($sformatf("256-beat buffer write took %0d cycles", took));
    buffer_check(256, 256);
  endtask

  // Events from every source, in order per source
  task automatic test_events(input int count);
    command_t commands[$];
    $display("[%0d] events: %0d of each source with commands", cycle, count);
    for (int i = 0; i < count; i++) begin
      sess_pending.push_back(make_sess_event($urandom_range(1)));
      rx_pending.push_back(make_rx_event($urandom_range(0, 200)));
      commands.push_back(random_command(20));
    end
    send_commands(commands);
    wait_commands_done(40000);
    wait (sess_pending.size() == 0 && rx_pending.size() == 0);
    wait_cycles(200);
    if (expect_sess.size() != 0 || expect_rx.size() != 0) begin
      fail($sformatf("%0d session and %0d RX events missing", expect_sess.size(), expect_rx.size()
           ));
    end
  endtask

  // RX fills the FIFO up to the reserve; fire events still get in
  task automatic test_fire_reserve();
    command_t commands[$];
    int bulk_beats = 0;
    int fires = 0;
    int sent_before;
    command_t command;
    $display("[%0d] events: fire reserve with the stream held", cycle);
    evt_hold = 1'b1;
    source_gap_percent = 0;
    wait_cycles(4);
    while (bulk_beats + 8 <= int'(EvtDepth - EvtReserve)) begin
      event_t item = make_rx_event(16 * 7);
      rx_pending.push_back(item);
      bulk_beats += 8;
    end
    // One more that cannot fit outside the reserve
    rx_pending.push_back(make_rx_event(16 * 15));
    wait_cycles(int'(EvtDepth) + 50);
    if (rx_pending.size() != 0 || !rxevt.tvalid) fail("RX source not left waiting at the reserve");
    if (rxevt.room_beats != 12'(EvtDepth - EvtReserve - bulk_beats)) begin
      fail($sformatf(
           "room_beats %0d, expected %0d", rxevt.room_beats, EvtDepth - EvtReserve - bulk_beats));
    end
    // A completion also waits
    do command = random_command(0); while (command.target != TO_HOST);
    commands.push_back(command);
    send_commands(commands);
    wait_cycles(20);
    if (expect_done.size() != 1) fail("completion written into the fire reserve");
    // Fill the reserve with two-beat fire events
    for (int i = 0; i < int'(EvtReserve) / 2; i++) begin
      event_t item = make_sess_event(1'b1);
      while (item.beats.size() != 2) item = make_sess_event(1'b1);
      sess_pending.push_back(item);
    end
    sent_before = expect_sess.size();
    wait_cycles(2 * int'(EvtReserve) + 40);
    fires = expect_sess.size() - sent_before;
    if (sess_pending.size() != 0 || evt_sess.valid) begin
      fail($sformatf("fire events refused inside the reserve, %0d left", sess_pending.size()));
    end
    if (rxevt.room_beats != 0) fail("room_beats not zero with the FIFO full");
    $display("[%0d] events: %0d fire events held in the reserve", cycle, fires);
    evt_hold = 1'b0;
    source_gap_percent = 20;
    wait_commands_done(10000);
    wait (rx_pending.size() == 0);
    wait_cycles(EvtDepth * 2);
    if (expect_sess.size() != 0 || expect_rx.size() != 0)
      fail("events lost after the reserve test");
  endtask

  // A register read offered in the first cycle out of reset is answered at
  // once with STATUS.ready clear, while every other port stays quiet until the
  // units finish initializing
  task automatic first_access_after_reset();
    logic [31:0] value;
    logic [31:0] early;
    fork
      reg_read(REG_STATUS, early);
      begin
        for (int i = 0; i < 40; i++) begin
          @(posedge clk);
          if (axi.awready || axi.arready || axi.wready || rxevt.tready || evt_sess.ready ||
              done_trig.ready || cmd_trig.valid || cmd_tmpl.valid || cmd_sess.valid) begin
            fail("a port accepts before the units finish initializing");
          end
        end
        units_init_done <= 1'b1;
      end
    join
    if (early[StatusReady] !== 1'b0)
      fail($sformatf("STATUS reads 0x%08x during initialization", early));
    wait_cycles(4);
    reg_read(REG_STATUS, value);
    if (value !== 32'h3) fail($sformatf("STATUS reads 0x%08x after initialization", value));
  endtask

  // Commands wait in the queue while CTRL.enable is clear
  task automatic test_enable();
    command_t commands[$];
    $display("[%0d] commands: held while the engine is disabled", cycle);
    reg_write(REG_CTRL, 32'h0);
    // Stay within the queue, which does not drain while disabled
    for (int i = 0; i < 12; i++) begin
      command_t command;
      do command = random_command(20); while (command.words.size() > 3);
      commands.push_back(command);
    end
    send_commands(commands);
    wait_cycles(100);
    if (dispatched_count != 0 || expect_done.size() != 12) fail("a command ran while disabled");
    reg_expect(REG_STATUS, 32'h1, "STATUS with commands held");
    reg_write(REG_CTRL, 32'h1);
    wait_commands_done(5000);
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  int events_at_reset = 0;

  task automatic flush_expectations();
    epoch++;
    expect_dispatch.delete();
    expect_done.delete();
    expect_sess.delete();
    expect_rx.delete();
    sess_pending.delete();
    rx_pending.delete();
    foreach (unit_queue[i]) unit_queue[i].delete();
    foreach (outstanding[i]) outstanding[i] = 0;
  endtask

  task automatic test_reset();
    command_t commands[$];
    logic [31:0] value;
    $display("[%0d] reset: in mid-traffic", cycle);
    for (int i = 0; i < 200; i++) begin
      commands.push_back(random_command(10));
      sess_pending.push_back(make_sess_event($urandom_range(1)));
      rx_pending.push_back(make_rx_event($urandom_range(0, 100)));
    end
    fork
      send_commands(commands);
      begin
        wait_cycles(300);
        rst <= 1'b1;
        units_init_done <= 1'b0;
      end
    join
    wait_cycles(4);
    if (axi.awready || axi.wready || axi.arready || rxevt.tready || evt_out.tvalid
        || axil.awready || axil.arready || done_trig.ready || done_sess.ready || evt_sess.ready) begin
      fail("a port accepts during reset");
    end
    flush_expectations();
    events_at_reset = events_seen;
    rst <= 1'b0;
    first_access_after_reset();
    reg_expect(REG_STAT_BASE + 12'(4 * STAT_EVENTS), 32'h0, "EVENTS after reset");
    reg_expect(REG_CTRL, 32'h0, "CTRL after reset");
    reg_write(REG_CTRL, 32'h1);
    reg_expect(REG_CMDQ_SPACE, CmdqWords, "CMDQ_SPACE after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    rst = 1'b1;
    units_init_done = 1'b0;
    stamp_next = 24'h5a_1234;
    tb_inc = '0;
    stat_in.ddr_error = 1'b0;
    stat_in.rx_drop = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.bready = 1'b0;
    axil.arvalid = 1'b0;
    axil.rready = 1'b0;
    axil.awaddr = '0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.araddr = '0;
    axi.awvalid = 1'b0;
    axi.wvalid = 1'b0;
    axi.wlast = 1'b0;
    axi.bready = 1'b0;
    axi.arvalid = 1'b0;
    axi.rready = 1'b0;
    axi.awid = '0;
    axi.awaddr = '0;
    axi.awlen = '0;
    axi.awsize = 3'd4;
    axi.awburst = 2'b01;
    axi.wdata = '0;
    axi.wstrb = '0;
    axi.arid = '0;
    axi.araddr = '0;
    axi.arlen = '0;
    axi.arsize = 3'd4;
    axi.arburst = 2'b01;
    done_trig.valid = 1'b0;
    done_tmpl.valid = 1'b0;
    done_sess.valid = 1'b0;
    evt_sess.valid = 1'b0;
    evt_sess.beats = '0;
    evt_sess.two_beats = 1'b0;
    evt_sess.fire = 1'b0;
    rxevt.tvalid = 1'b0;
    rxevt.tdata = '0;
    rxevt.tkeep = '0;
    rxevt.tlast = 1'b0;
    hbuf_txb.req = 1'b0;
    hbuf_txb.addr = '0;
    hbuf_tmpl.req = 1'b0;
    hbuf_tmpl.addr = '0;
    foreach (hbuf_model[i]) hbuf_model[i] = 8'h00;

    fork
      complete_loop(0);
      complete_loop(1);
      complete_loop(2);
      sess_source();
      rx_source();
      reader(0);
      reader(1);
    join_none

    wait_cycles(8);
    rst <= 1'b0;
    first_access_after_reset();

    test_registers();
    test_enable();
    test_commands(200, 0);
    test_commands(300, 30);
    w_gap_percent   = 30;
    b_stall_percent = 30;
    test_commands(200, 10);
    w_gap_percent   = 0;
    b_stall_percent = 0;
    test_queue_full();
    test_buffer();
    test_write_rate();
    test_events(150);
    test_fire_reserve();
    evt_stall_percent = 0;
    cmd_stall_percent = 0;
    done_delay_max = 1;
    test_commands(300, 5);
    evt_stall_percent = 20;
    cmd_stall_percent = 30;
    done_delay_max = 12;
    test_reset();
    test_commands(50, 10);
    test_events(30);

    begin
      logic [31:0] events_count;
      reg_read(REG_STAT_BASE + 12'(4 * STAT_EVENTS), events_count);
      $display("[%0d] %0d events read since the last reset, EVENTS reads %0d", cycle,
               events_seen - events_at_reset, events_count);
      if (events_count != 32'(events_seen - events_at_reset)) fail("EVENTS count differs");
    end
    $display("[%0d] %0d commands dispatched, %0d completions, %0d events", cycle, dispatched_count,
             done_seen, events_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
