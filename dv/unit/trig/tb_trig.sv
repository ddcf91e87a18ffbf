// Trigger unit testbench

module tb_trig;
  import mz_pkg::*;

  localparam int Triggers = CfgTriggers;
  localparam int Sessions = CfgSessions;
  localparam int Templates = CfgTemplates;
  localparam int Buckets = CfgBankBuckets;
  localparam int Ways = CfgWays;
  localparam int CamEntries = CfgCamEntries;
  localparam int WatchdogCycles = 4_000_000;

  // First hit after the last beat of a tick: beat 0 is registered at the
  // port, hashed and read, then compared, reserved and ordered
  localparam int HitLatency = 4;

  logic clk;
  logic rst;
  logic init_done;
  int unsigned cycle;
  int errors;

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_axis_if #(
      .DataW(TickDataW),
      .UserW(1)
  ) tick ();
  mz_cmd_if cmd ();
  mz_done_if done ();
  mz_hit_if hit ();
  mz_install_if install ();
  mz_gen_if gen ();
  mz_bind_if binding ();
  mz_fire_rpt_if fire_rpt ();

  mz_trig dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .tick(tick),
      .cmd(cmd),
      .done(done),
      .hit(hit),
      .install(install),
      .gen(gen),
      .binding(binding),
      .fire_rpt(fire_rpt)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the table, written from the specification
  // ---------------------------------------------------------------------------

  typedef struct {
    bit armed;
    logic [31:0] instr;
    side_e side;
    cond_e cond;
    longint price;
    int tmpl;
    int sid;
    int gen;
    int fires;
    spec_e spec;
    int unsigned stamp;
    int outstanding;
  } model_trigger_t;

  typedef struct {
    int trg;
    int tmpl;
    int sid;
    int gen;
    spec_e spec;
    int ctr;
    int len;
    bit refuse;
    refuse_reason_e reason;
    // Refused at the compare, so it may leave in any order
    bit aside;
    bit first;
    bit last;
    logic [31:0] instr;
    longint price;
    longint qty;
  } expected_hit_t;

  typedef struct {
    int trg;
    int tmpl;
  } report_t;

  model_trigger_t triggers[Triggers];
  bit tmpl_bound[Templates];
  int tmpl_sid[Templates];
  int tmpl_ctr[Templates];
  int tmpl_len[Templates];
  int sess_gen[Sessions];
  bit sess_active[Sessions];
  int sess_burst[Sessions];
  int sess_tokens[Sessions];
  int unsigned model_stamp;
  expected_hit_t expected[$];
  report_t reports[$];
  int hits_seen;
  int fires_total[Triggers];
  int armed_fires[Triggers];

  int sink_ready_percent;
  bit sink_stall;
  bit kill_all;
  logic [Sessions-1:0] kill_sess;
  bit ticks_enable;

  int table_full_count;
  int max_tick_to_hit;
  int last_beat_cycle;
  bit measure_latency;
  bit latency_taken;

  function automatic int bucket_of(int bank, logic [31:0] instr);
    logic [15:0] hash;
    hash = bank ? bucket_hash1(instr) : bucket_hash0(instr);
    return int'(hash) % Buckets;
  endfunction

  function automatic bit condition_met(model_trigger_t trigger, longint price);
    case (trigger.cond)
      COND_ANY: return 1'b1;
      COND_LE:  return price <= trigger.price;
      COND_LT:  return price < trigger.price;
      COND_GE:  return price >= trigger.price;
      COND_GT:  return price > trigger.price;
      COND_EQ:  return price == trigger.price;
      default:  return 1'b0;
    endcase
  endfunction

  // Serial-number order of two stamps
  function automatic bit older(int unsigned a, int unsigned b);
    logic [StampW-1:0] diff;
    diff = StampW'(a - b);
    return diff[StampW-1];
  endfunction

  function automatic int live_at(int sid, int generation);
    int count = 0;
    foreach (triggers[i]) begin
      if (triggers[i].armed && triggers[i].sid == sid && triggers[i].gen == generation) count++;
    end
    return count;
  endfunction

  function automatic int template_use(int tmpl);
    int count = 0;
    foreach (triggers[i]) begin
      if (triggers[i].tmpl == tmpl) begin
        if (triggers[i].armed) count++;
      end
    end
    foreach (reports[i]) if (reports[i].tmpl == tmpl) count++;
    foreach (expected[i]) if (expected[i].tmpl == tmpl) count++;
    return count;
  endfunction

  // Hits of one tick in arming order
  function automatic void model_tick(logic [31:0] instr, side_e side, longint price, longint qty);
    int order[$];
    expected_hit_t items[$];
    bit drained[Sessions];
    int first_index = -1;
    int last_index = -1;
    foreach (triggers[i]) begin
      if (triggers[i].armed && triggers[i].fires > 0 && triggers[i].instr == instr &&
          triggers[i].side == side && condition_met(
              triggers[i], price
          )) begin
        order.push_back(i);
      end
    end
    for (int a = 0; a < order.size(); a++) begin
      for (int b = a + 1; b < order.size(); b++) begin
        if (older(triggers[order[b]].stamp, triggers[order[a]].stamp)) begin
          int keep = order[a];
          order[a] = order[b];
          order[b] = keep;
        end
      end
    end
    foreach (drained[s]) drained[s] = sess_burst[s] != 0 && sess_tokens[s] == 0;
    foreach (order[k]) begin
      expected_hit_t item;
      int trg = order[k];
      item.trg = trg;
      item.tmpl = triggers[trg].tmpl;
      item.sid = triggers[trg].sid;
      item.gen = triggers[trg].gen;
      item.spec = triggers[trg].spec;
      item.ctr = tmpl_ctr[item.tmpl];
      item.len = tmpl_len[item.tmpl];
      item.first = 1'b0;
      item.last = 1'b0;
      item.instr = instr;
      item.price = price;
      item.qty = qty;
      item.refuse = 1'b1;
      item.reason = RSN_SESSION;
      item.aside = 1'b1;
      if (sess_active[item.sid] && sess_gen[item.sid] == item.gen) begin
        if (kill_all || kill_sess[item.sid]) begin
          item.reason = RSN_KILL;
        end else if (sess_burst[item.sid] != 0 && sess_tokens[item.sid] == 0) begin
          item.reason = RSN_RATE;
          item.aside  = drained[item.sid];
        end else begin
          item.refuse = 1'b0;
          item.aside  = 1'b0;
          if (sess_burst[item.sid] != 0) sess_tokens[item.sid]--;
        end
      end
      triggers[trg].fires--;
      triggers[trg].outstanding++;
      fires_total[trg]++;
      if (triggers[trg].fires == 0 || (item.refuse && item.reason == RSN_SESSION)) begin
        triggers[trg].armed = 1'b0;
      end
      items.push_back(item);
    end

    // Mark the first and last of the hits that keep the arming order
    foreach (items[k]) begin
      if (!items[k].aside) begin
        if (first_index < 0) first_index = k;
        last_index = k;
      end
    end
    if (first_index >= 0) begin
      items[first_index].first = 1'b1;
      items[last_index].last   = 1'b1;
    end
    foreach (items[k]) expected.push_back(items[k]);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: no finish after %0d cycles", WatchdogCycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Beats are driven in mid-cycle, back to back
  task automatic send_ticks(int count, logic [31:0] instr, side_e side, longint price, longint qty,
                            int gap = 0);
    tick_beat0_t beat0;
    tick_beat1_t beat1;
    @(negedge clk);
    for (int k = 0; k < count; k++) begin
      beat0 = '0;
      beat0.instr = instr;
      beat0.side = side;
      beat0.price = price;
      beat1 = '0;
      beat1.qty = qty + k;
      beat1.feed_seq = 32'(qty + k);
      beat1.feed_time = cycle;
      tick.tdata = 128'(beat0);
      tick.tlast = 1'b0;
      tick.tvalid = 1'b1;
      while (!tick.tready) @(negedge clk);
      @(negedge clk);
      tick.tdata = 128'(beat1);
      tick.tlast = 1'b1;
      while (!tick.tready) @(negedge clk);
      last_beat_cycle = cycle;
      latency_taken   = 0;
      @(negedge clk);
      model_tick(instr, side, price, qty + k);
      if (gap > 0 && k < count - 1) begin
        tick.tvalid = 1'b0;
        repeat (gap) @(negedge clk);
      end
    end
    tick.tvalid = 1'b0;
    @(posedge clk);
  endtask

  task automatic send_tick(logic [31:0] instr, side_e side, longint price, longint qty);
    send_ticks(1, instr, side, price, qty);
  endtask

  task automatic do_command(logic [127:0] word0, logic [127:0] word1, int words,
                            output status_e status, output logic [63:0] detail);
    cmd.words <= '0;
    cmd.words[0] <= word0;
    cmd.words[1] <= word1;
    cmd.nwords <= 4'(words);
    cmd.valid <= 1'b1;
    do @(negedge clk); while (!cmd.ready);
    @(posedge clk);
    cmd.valid <= 1'b0;
    do @(negedge clk); while (!(done.valid && done.ready));
    status = done.status;
    detail = done.detail;
    if (done.tag != word0[31:16] || done.opcode != opcode_e'(word0[7:0])) begin
      fail($sformatf(
           "completion tag %0h opcode %0h for command tag %0h opcode %0h",
           done.tag,
           done.opcode,
           word0[31:16],
           word0[7:0]
           ));
    end
    @(posedge clk);
  endtask

  function automatic logic [127:0] arm_word0(bit modify, int trg, int tmpl, logic [31:0] instr,
                                             side_e side, cond_e cond, int fires, spec_e spec,
                                             int tag);
    cmd_arm_w0_t word;
    word = '0;
    word.opcode = modify ? OP_MODIFY : OP_ARM;
    word.words = 8'd2;
    word.tag = 16'(tag);
    word.trg = trg_t'(trg);
    word.tmpl = tmpl_t'(tmpl);
    word.side = side;
    word.cond = cond;
    word.spec = spec;
    word.fires = 8'(fires);
    word.instr = instr;
    return 128'(word);
  endfunction

  int tag_next;
  bit place_check;
  logic [63:0] place_want;

  // Shared with forked branches, which Verilator gives copies of automatic variables
  int holds;
  bit sent;
  bit stream_watch;
  int stream_trg;
  int stream_hits;
  status_e race_status;
  logic [63:0] race_detail;

  // ARM or MODIFY, checked against the model
  task automatic arm(bit modify, int trg, int tmpl, logic [31:0] instr, side_e side, cond_e cond,
                     longint price, int fires, spec_e spec = SPEC_HEADER, bit expect_any = 0);
    status_e status;
    status_e want;
    logic [63:0] detail;
    cmd_arm_w1_t word1;
    word1 = '0;
    word1.price = price;
    tag_next++;
    do_command(arm_word0(modify, trg, tmpl, instr, side, cond, fires, spec, tag_next), 128'(word1),
               2, status, detail);
    if (trg >= Triggers || tmpl >= Templates || fires == 0 || cond > COND_EQ) want = ST_BAD_FIELD;
    else if (modify && !triggers[trg].armed) want = ST_NO_TRIGGER;
    else if (!tmpl_bound[tmpl]) want = ST_NO_TEMPLATE;
    else if (!sess_active[tmpl_sid[tmpl]]) want = ST_NO_SESSION;
    else if (!modify && triggers[trg].armed) want = ST_TRG_EXISTS;
    else want = ST_OK;
    if (status == ST_TABLE_FULL && want == ST_OK) begin
      table_full_count++;
      if (!expect_any) fail($sformatf("ARM trigger %0d: table full", trg));
      return;
    end
    if (status != want) begin
      fail($sformatf(
           "%s trigger %0d: status %s, model %s",
           modify ? "MODIFY" : "ARM",
           trg,
           status.name(),
           want.name()
           ));
      return;
    end
    if (status != ST_OK) return;
    check_place(detail, instr);
    if (place_check && (detail[63] != place_want[63] || detail[15:0] != place_want[15:0])) begin
      fail($sformatf(
           "ARM trigger %0d placed at %0h cam %0d, model %0h cam %0d",
           trg,
           detail[15:0],
           detail[63],
           place_want[15:0],
           place_want[63]
           ));
    end
    if (!modify) begin
      if (detail[24+:StampW] != StampW'(model_stamp)) begin
        fail($sformatf("ARM trigger %0d: stamp %0d, model %0d", trg, detail[24+:StampW], model_stamp
             ));
      end
      triggers[trg].stamp = model_stamp;
      model_stamp++;
    end else if (detail[24+:StampW] != StampW'(triggers[trg].stamp)) begin
      fail($sformatf("MODIFY trigger %0d changed its stamp", trg));
    end
    triggers[trg].armed = 1'b1;
    triggers[trg].instr = instr;
    triggers[trg].side = side;
    triggers[trg].cond = cond;
    triggers[trg].price = price;
    triggers[trg].tmpl = tmpl;
    triggers[trg].sid = tmpl_sid[tmpl];
    triggers[trg].gen = sess_gen[tmpl_sid[tmpl]];
    triggers[trg].fires = fires;
    triggers[trg].spec = spec;
    armed_fires[trg] = modify ? armed_fires[trg] + fires : fires;
    if (!modify) fires_total[trg] = 0;
  endtask

  // A bank place must be one of the instrument's buckets
  task automatic check_place(logic [63:0] detail, logic [31:0] instr);
    if (detail[63] != detail[15])
      fail($sformatf("place code %0h disagrees with bit 63", detail[15:0]));
    if (detail[63]) begin
      if (detail[14:0] >= CamEntries) fail($sformatf("CAM place %0d out of range", detail[14:0]));
    end else begin
      int bank = int'(detail[14]);
      int bucket = int'(detail[13:2]);
      if (bucket != bucket_of(bank, instr) || int'(detail[1:0]) >= Ways) begin
        fail($sformatf(
             "place bank %0d bucket %0d way %0d is not a bucket of 0x%08x",
             bank,
             bucket,
             detail[1:0],
             instr
             ));
      end
    end
  endtask

  task automatic disarm(int trg, output disarm_outcome_e outcome, output int count);
    status_e status;
    status_e want;
    logic [63:0] detail;
    cmd_disarm_t word;
    word = '0;
    word.opcode = OP_DISARM;
    word.words = 8'd1;
    tag_next++;
    word.tag = 16'(tag_next);
    word.trg = trg_t'(trg);
    do_command(128'(word), '0, 1, status, detail);
    outcome = disarm_outcome_e'(detail[1:0]);
    count = int'(detail[15:8]);
    want = ST_OK;
    if (trg >= Triggers) want = ST_BAD_FIELD;
    else if (!triggers[trg].armed && triggers[trg].outstanding == 0) want = ST_NO_TRIGGER;
    if (status != want) begin
      fail($sformatf("DISARM trigger %0d: status %s, model %s", trg, status.name(), want.name()));
    end
    if (status == ST_OK) begin
      disarm_outcome_e model_outcome;
      if (!triggers[trg].armed) model_outcome = DISARM_EXHAUSTED;
      else if (triggers[trg].outstanding > 0) model_outcome = DISARM_LOST;
      else model_outcome = DISARM_WON;
      if (outcome != model_outcome || count != triggers[trg].outstanding) begin
        fail($sformatf(
             "DISARM trigger %0d: %s with %0d reserved, model %s with %0d",
             trg,
             outcome.name(),
             count,
             model_outcome.name(),
             triggers[trg].outstanding
             ));
      end
      triggers[trg].armed = 1'b0;
    end
  endtask

  task automatic bind_template(int tmpl, int sid, int ctr, int len);
    // Pulses are driven in mid-cycle so that back-to-back calls never collide
    @(negedge clk);
    binding.valid = 1'b1;
    binding.tmpl = tmpl_t'(tmpl);
    binding.sid = sid_t'(sid);
    binding.ctr_mask = ctr_mask_t'(ctr);
    binding.len = TmplLenW'(len);
    @(negedge clk);
    binding.valid = 1'b0;
    @(posedge clk);
    tmpl_bound[tmpl] = 1'b1;
    tmpl_sid[tmpl]   = sid;
    tmpl_ctr[tmpl]   = ctr;
    tmpl_len[tmpl]   = len;
  endtask

  // Install bumps the generation, handback keeps it
  task automatic install_session(int sid, bit active, int burst = 0, int period = 1);
    cmd_install_w0_t word;
    word = '0;
    word.opcode = OP_SESS_INSTALL;
    word.sid = sid_t'(sid);
    word.rate_burst = 16'(burst);
    word.rate_period = 16'(period);
    if (active) sess_gen[sid] = (sess_gen[sid] + 1) % (1 << GenW);
    @(negedge clk);
    install.valid = 1'b1;
    install.sid = sid_t'(sid);
    install.gen = gen_t'(sess_gen[sid]);
    install.active = active;
    install.words = '0;
    install.words[0] = 128'(word);
    @(negedge clk);
    install.valid = 1'b0;
    @(posedge clk);
    sess_active[sid] = active;
    if (active) begin
      sess_burst[sid]  = burst;
      sess_tokens[sid] = burst;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Session-side model: takes hits, reports fires when told
  // ---------------------------------------------------------------------------

  // A refused hit may match a hit refused at the compare, in any order. Every
  // other hit matches the oldest hit that keeps the arming order.
  function automatic int next_expected(bit refuse, int trg);
    foreach (expected[i]) begin
      if (refuse && expected[i].aside && expected[i].trg == trg) return i;
    end
    foreach (expected[i]) begin
      if (!expected[i].aside) return i;
    end
    return -1;
  endfunction

  // Sample in mid-cycle, where every value is settled
  always @(negedge clk) begin
    if (!rst && hit.valid && hit.ready) begin
      expected_hit_t want;
      hits_seen++;
      if (stream_watch) begin
        if (hit.trg == trg_t'(stream_trg)) stream_hits++;
        reports.push_back('{trg: int'(hit.trg), tmpl: int'(hit.tmpl)});
      end else if (next_expected(hit.refuse, int'(hit.trg)) < 0) begin
        fail($sformatf("unexpected hit of trigger %0d", hit.trg));
      end else begin
        int index = next_expected(hit.refuse, int'(hit.trg));
        want = expected[index];
        expected.delete(index);
        if (hit.trg != trg_t'(want.trg) || hit.tmpl != tmpl_t'(want.tmpl) || hit.sid != sid_t'(want.sid) ||
            hit.gen != gen_t'(want.gen) || hit.spec != want.spec || hit.ctr_mask != ctr_mask_t'(want.ctr) ||
            hit.tmpl_len != TmplLenW'(want.len) || hit.tick_first != want.first ||
            hit.tick_last != want.last || hit.refuse != want.refuse ||
            (want.refuse && hit.reason != want.reason) || hit.tick.instr != want.instr ||
            hit.tick.price != want.price || hit.tick.qty != want.qty) begin
          fail($sformatf(
               "hit trg %0d tmpl %0d sid %0d gen %0d first %0d last %0d refuse %0d reason %0d, model trg %0d tmpl %0d sid %0d gen %0d first %0d last %0d refuse %0d reason %0d",
               hit.trg,
               hit.tmpl,
               hit.sid,
               hit.gen,
               hit.tick_first,
               hit.tick_last,
               hit.refuse,
               hit.reason,
               want.trg,
               want.tmpl,
               want.sid,
               want.gen,
               want.first,
               want.last,
               want.refuse,
               want.reason
               ));
        end
        reports.push_back('{trg: want.trg, tmpl: want.tmpl});
      end
    end
  end

  // First hit of a tick, counted from the cycle of its last beat
  always @(negedge clk) begin
    if (!rst && measure_latency && !latency_taken && hit.valid && hit.tick_first) begin
      latency_taken = 1;
      if (int'(cycle) - last_beat_cycle > max_tick_to_hit)
        max_tick_to_hit = int'(cycle) - last_beat_cycle;
    end
  end

  always @(posedge clk) begin
    hit.ready <= !sink_stall && ($urandom_range(99) < sink_ready_percent);
  end

  task automatic release_reports(int count = 1 << 30);
    while (reports.size() > 0 && count > 0) begin
      report_t item = reports.pop_front();
      @(negedge clk);
      fire_rpt.valid = 1'b1;
      fire_rpt.trg   = trg_t'(item.trg);
      fire_rpt.tmpl  = tmpl_t'(item.tmpl);
      @(negedge clk);
      fire_rpt.valid = 1'b0;
      @(posedge clk);
      triggers[item.trg].outstanding--;
      count--;
    end
  endtask

  task automatic drain_hits(int limit = 20000);
    int waited = 0;
    while (expected.size() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
      // Report fires when the unit runs out of room for fires out
      if (waited % 300 == 0) release_reports();
    end
    if (expected.size() > 0) fail($sformatf("%0d expected hits never came", expected.size()));
    wait_cycles(12);
  endtask

  // Template use and install guard at a quiet point
  task automatic check_counts();
    int quiet = 0;
    // Let queued retirements finish first
    for (int waited = 0; waited < 5000 && quiet < 4; waited++) begin
      @(posedge clk);
      quiet = (dut.u_upd.state == dut.u_upd.E_IDLE && dut.u_retire.empty) ? quiet + 1 : 0;
    end
    for (int t = 0; t < Templates; t++) begin
      if (binding.tmpl_busy[t] != (template_use(t) != 0)) begin
        fail($sformatf(
             "template %0d busy %0d, model use %0d", t, binding.tmpl_busy[t], template_use(t)));
      end
    end
    for (int s = 0; s < Sessions; s++) begin
      bit want = live_at(s, (sess_gen[s] + 1) % (1 << GenW)) != 0;
      if (gen.install_block[s] != want) begin
        fail($sformatf("session %0d install_block %0d, model %0d", s, gen.install_block[s], want));
      end
    end
    if (gen.stamp_next != StampW'(model_stamp)) begin
      fail($sformatf("stamp_next %0d, model %0d", gen.stamp_next, model_stamp));
    end
    foreach (triggers[i]) begin
      if (fires_total[i] > armed_fires[i])
        fail($sformatf("trigger %0d fired %0d of %0d", i, fires_total[i], armed_fires[i]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and set-up
  // ---------------------------------------------------------------------------

  task automatic model_reset();
    foreach (triggers[i]) begin
      triggers[i].armed = 0;
      triggers[i].instr = '0;
      triggers[i].side = SIDE_BID;
      triggers[i].cond = COND_ANY;
      triggers[i].price = 0;
      triggers[i].tmpl = 0;
      triggers[i].sid = 0;
      triggers[i].gen = 0;
      triggers[i].fires = 0;
      triggers[i].spec = SPEC_NONE;
      triggers[i].stamp = 0;
      triggers[i].outstanding = 0;
      fires_total[i] = 0;
      armed_fires[i] = 0;
    end
    foreach (tmpl_bound[t]) begin
      tmpl_bound[t] = 0;
      tmpl_sid[t]   = 0;
      tmpl_ctr[t]   = 0;
      tmpl_len[t]   = 0;
    end
    foreach (sess_gen[s]) begin
      sess_gen[s] = 0;
      sess_active[s] = 0;
      sess_burst[s] = 0;
      sess_tokens[s] = 0;
    end
    model_stamp = 0;
    expected.delete();
    reports.delete();
  endtask

  task automatic apply_reset();
    rst <= 1'b1;
    tick.tvalid = 1'b0;
    tick.tdata  = '0;
    tick.tlast  = 1'b0;
    tick.tkeep  = '1;
    tick.tuser  = '0;
    cmd.valid  <= 1'b0;
    cmd.words  <= '0;
    cmd.nwords <= '0;
    install.valid = 1'b0;
    install.sid = '0;
    install.gen = '0;
    install.active = 1'b0;
    install.words = '0;
    binding.valid = 1'b0;
    binding.tmpl = '0;
    binding.sid = '0;
    binding.ctr_mask = '0;
    binding.len = '0;
    fire_rpt.valid = 1'b0;
    fire_rpt.trg = '0;
    fire_rpt.tmpl = '0;
    wait_cycles(4);
    rst <= 1'b0;
    model_reset();
    @(negedge clk);
    if (tick.tready || hit.valid || done.valid) fail("port active in the first cycle after reset");
    while (!init_done) begin
      if (tick.tready || hit.valid) fail("port active during the initialization sweep");
      @(negedge clk);
    end
    @(posedge clk);
  endtask

  // Sessions installed, templates bound round-robin
  task automatic setup_sessions();
    for (int s = 0; s < Sessions; s++) install_session(s, 1'b1);
    for (int t = 0; t < Templates; t++) bind_template(t, t % Sessions, t % 4, 40 + t);
  endtask

  assign done.ready = 1'b1;
  assign cfg.kill_all = kill_all;
  assign cfg.kill_sess = kill_sess;
  assign cfg.timer_tick = 16'd575;
  assign cfg.ready = 1'b1;
  assign cfg.enable = ticks_enable;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Ordered hits on one instrument, from bank ways and the CAM
  task automatic test_order();
    logic [31:0] instr = 32'h0004_a100;
    int count = (2 * Ways + 3 < Triggers) ? 2 * Ways + 3 : Triggers;
    $display("[%0d] test order: %0d triggers on one instrument", cycle, count);
    // Fill the two buckets alternately, bank 0 on a tie, then the CAM
    for (int i = 0; i < count; i++) begin
      int trg = (i * 7 + 3) % Triggers;
      place_check = 1;
      place_want  = '0;
      if (i < 2 * Ways) begin
        place_want[14]   = 1'(i % 2);
        place_want[13:2] = 12'(bucket_of(i % 2, instr));
        place_want[1:0]  = 2'(i / 2);
      end else begin
        place_want[63]   = 1'b1;
        place_want[15:0] = 16'h8000 | 16'(i - 2 * Ways);
      end
      arm(0, trg, i % Templates, instr, SIDE_ASK, (i % 3 == 0) ? COND_ANY : COND_LE,
          64'sd6431250000 + i, 1 + i % 3);
    end
    place_check = 0;
    measure_latency = 1;
    for (int n = 0; n < 4; n++) begin
      send_tick(instr, SIDE_ASK, 64'sd6431250000, 100 + n);
      drain_hits();
    end
    measure_latency = 0;
    send_tick(instr, SIDE_BID, 64'sd6431250000, 7);
    send_tick(instr + 1, SIDE_ASK, 64'sd6431250000, 8);
    drain_hits();
    release_reports();
    check_counts();
  endtask

  // DR-2: two ticks two cycles apart on fires=1 triggers
  task automatic test_back_to_back(bit with_disarm, int gap);
    logic [31:0] instr = 32'h0077_0000 + 32'(gap) + (with_disarm ? 32'h100 : 0);
    disarm_outcome_e outcome;
    int count;
    int first = 1 % Triggers;
    int second = 2 % Triggers;
    $display("[%0d] test two ticks %0d cycles apart, disarm between %0d", cycle, gap + 2,
             with_disarm);
    arm(0, first, 0, instr, SIDE_BID, COND_ANY, 0, 1);
    arm(0, second, 1 % Templates, instr, SIDE_BID, COND_ANY, 0, 1);
    sink_stall = 1;
    if (with_disarm) begin
      send_tick(instr, SIDE_BID, 5, 1);
      disarm(second, outcome, count);
      send_tick(instr, SIDE_BID, 5, 2);
    end else begin
      send_ticks(2, instr, SIDE_BID, 5, 1, gap);
    end
    wait_cycles(8);
    sink_stall = 0;
    drain_hits();
    release_reports();
    check_counts();
  endtask

  // ARM again of a trigger whose last fire still waits to leave the unit
  task automatic test_rearm_exhausted();
    logic [31:0] instr = 32'h0044_0000;
    int trg = 4 % Triggers;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test ARM of a trigger whose last fire waits", cycle);
    arm(0, trg, 0, instr, SIDE_BID, COND_ANY, 0, 1);
    sink_stall = 1;
    send_tick(instr, SIDE_BID, 0, 1);
    fork
      arm(0, trg, 1 % Templates, instr, SIDE_BID, COND_ANY, 0, 2);
      begin
        wait_cycles(30);
        sink_stall = 0;
      end
    join
    drain_hits();
    send_tick(instr, SIDE_BID, 0, 2);
    drain_hits();
    release_reports();
    disarm(trg, outcome, count);
    check_counts();
  endtask

  // Each price condition below, at and above its price, across the word halves
  task automatic test_conditions();
    logic [31:0] instr = 32'h0033_0000;
    longint prices[5] = '{
        64'sd6431250000,
        -64'sd5,
        64'sh0000_0000_8000_0000,
        64'sh0000_0001_0000_0000,
        -64'sh0000_0001_0000_0000
    };
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test price conditions", cycle);
    foreach (prices[p]) begin
      for (int c = 0; c <= int'(COND_EQ) && c < Triggers; c++) begin
        arm(0, c, c % Templates, instr, SIDE_ASK, cond_e'(c), prices[p], 3);
      end
      send_tick(instr, SIDE_ASK, prices[p] - 1, 1);
      send_tick(instr, SIDE_ASK, prices[p], 2);
      send_tick(instr, SIDE_ASK, prices[p] + 1, 3);
      drain_hits();
      release_reports();
      for (int c = 0; c <= int'(COND_EQ) && c < Triggers; c++) begin
        disarm(c, outcome, count);
      end
    end
    check_counts();
  endtask

  // A tick and a DISARM or MODIFY entering together
  task automatic test_same_cycle(bit modify, int shift);
    logic [31:0] instr = 32'h0055_0000 + 32'(shift) + (modify ? 32'h100 : 0);
    int trg = 3 % Triggers;
    cmd_disarm_t word;
    cmd_arm_w1_t word1;
    bit hit_seen;
    $display("[%0d] test same-cycle tick and %s, shift %0d", cycle, modify ? "MODIFY" : "DISARM",
             shift);
    arm(0, trg, 2 % Templates, instr, SIDE_ASK, COND_GE, 100, 2);
    sink_stall = 1;
    word = '0;
    word.opcode = OP_DISARM;
    word.words = 8'd1;
    word.tag = 16'hbeef;
    word.trg = trg_t'(trg);
    word1 = '0;
    word1.price = 300;
    hits_seen = 0;
    fork
      begin
        wait_cycles(shift);
        send_tick(instr, SIDE_ASK, 200, 9);
      end
      begin
        if (modify) begin
          do_command(arm_word0(
                     1, trg, 2 % Templates, instr, SIDE_ASK, COND_GE, 1, SPEC_NONE, 16'hbeef),
                     128'(word1), 2, race_status, race_detail);
        end else begin
          do_command(128'(word), '0, 1, race_status, race_detail);
        end
      end
    join
    // The tick hit exactly when it came ahead of the update
    sink_stall = 0;
    wait_cycles(20);
    hit_seen = (hits_seen != 0);
    if (modify) begin
      // After MODIFY the price 300 floor blocks a 200 tick
      $display("[%0d]   tick hit %0d ahead of MODIFY", cycle, hit_seen);
      if (race_status != ST_OK) fail("same-cycle MODIFY failed");
      expected.delete();
      triggers[trg].price = 300;
      triggers[trg].spec  = SPEC_NONE;
      triggers[trg].fires = 1;
      triggers[trg].armed = 1;
      armed_fires[trg] += 1;
      if (hit_seen) fires_total[trg] = 1;
      triggers[trg].outstanding = hit_seen;
    end else begin
      disarm_outcome_e outcome = disarm_outcome_e'(race_detail[1:0]);
      expected.delete();
      if (race_status != ST_OK) fail("same-cycle DISARM failed");
      $display("[%0d]   tick hit %0d, DISARM %s", cycle, hit_seen, outcome.name());
      // A hit ahead of the DISARM leaves it LOST, or EXHAUSTED when it took the last fire
      if (hit_seen != (outcome == DISARM_LOST || outcome == DISARM_EXHAUSTED) ||
          int'(race_detail[15:8]) != int'(hit_seen)) begin
        fail($sformatf(
             "same-cycle DISARM: hit %0d but outcome %s count %0d",
             hit_seen,
             outcome.name(),
             race_detail[15:8]
             ));
      end
      triggers[trg].armed = 0;
      triggers[trg].outstanding = hit_seen;
    end
    release_reports();
    if (modify) begin
      send_tick(instr, SIDE_ASK, 200, 10);
      send_tick(instr, SIDE_ASK, 300, 11);
      drain_hits();
      release_reports();
      begin
        disarm_outcome_e outcome;
        int count;
        disarm(trg, outcome, count);
      end
    end
    check_counts();
  endtask

  // A reserved fire, a drain move of its entry, then another tick
  task automatic test_drain_after_hit();
    logic [31:0] instr;
    int base;
    int bucket0;
    int bucket1;
    int fillers[$];
    int target;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test hit then drain move then tick", cycle);
    if (Triggers < 2 * Ways + 2) return;
    instr = 32'h0100_0000;
    bucket0 = bucket_of(0, instr);
    bucket1 = bucket_of(1, instr);
    base = Triggers / 2;
    // Fill both buckets with one instrument, then one more goes to the CAM
    for (int i = 0; i < 2 * Ways; i++) begin
      arm(0, base + i, 0, instr, SIDE_BID, COND_ANY, 0, 5);
      fillers.push_back(base + i);
    end
    target = base + 2 * Ways;
    arm(0, target, 1 % Templates, instr, SIDE_ASK, COND_ANY, 0, 1);
    sink_stall = 1;
    send_tick(instr, SIDE_ASK, 1, 1);
    wait_cycles(6);
    // Free a way so the drain moves the CAM entry while its fire waits
    disarm(fillers[0], outcome, count);
    wait_cycles(40);
    send_tick(instr, SIDE_ASK, 1, 2);
    wait_cycles(10);
    sink_stall = 0;
    drain_hits();
    release_reports();
    for (int i = 1; i < fillers.size(); i++) disarm(fillers[i], outcome, count);
    check_counts();
  endtask

  // DR-10 churn at 75% fill
  task automatic test_churn(int operations);
    int armed_ids[$];
    int free_ids[$];
    int target = (Triggers * 3) / 4;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test churn at 75%% fill, %0d operations", cycle, operations);
    table_full_count = 0;
    max_tick_to_hit  = 0;
    for (int i = 0; i < Triggers; i++) if (!triggers[i].armed) free_ids.push_back(i);
    free_ids.shuffle();
    // Fill to 75%, then disarm one and arm another for every step
    while (armed_ids.size() < target && free_ids.size() > 0) begin
      int trg = free_ids.pop_front();
      arm(0, trg, $urandom_range(Templates - 1), $urandom(), side_e'($urandom_range(1)), COND_ANY,
          0, 1, SPEC_HEADER, 1);
      if (triggers[trg].armed) armed_ids.push_back(trg);
      else free_ids.push_back(trg);
    end
    $display("[%0d]   churn filled to %0d of %0d, %0d table_full", cycle, armed_ids.size(),
             Triggers, table_full_count);
    for (int n = 0; n < operations; n++) begin
      if (n % 2 == 0 || armed_ids.size() >= target) begin
        int pick = $urandom_range(armed_ids.size() - 1);
        int trg = armed_ids[pick];
        armed_ids.delete(pick);
        disarm(trg, outcome, count);
        free_ids.push_back(trg);
      end else begin
        int pick = $urandom_range(free_ids.size() - 1);
        int trg = free_ids[pick];
        free_ids.delete(pick);
        arm(0, trg, $urandom_range(Templates - 1), $urandom(), side_e'($urandom_range(1)), COND_ANY,
            0, 1, SPEC_HEADER, 1);
        if (triggers[trg].armed) armed_ids.push_back(trg);
        else free_ids.push_back(trg);
      end
      // Tick an armed trigger now and then, timing its first hit
      if (n % 50 == 25 && armed_ids.size() > 0) begin
        int trg = armed_ids[$urandom_range(armed_ids.size()-1)];
        measure_latency = 1;
        send_tick(triggers[trg].instr, triggers[trg].side, 0, n);
        drain_hits();
        measure_latency = 0;
        release_reports();
        for (int k = armed_ids.size() - 1; k >= 0; k--) begin
          if (!triggers[armed_ids[k]].armed) begin
            free_ids.push_back(armed_ids[k]);
            armed_ids.delete(k);
          end
        end
      end
      if (n % 1000 == 0)
        $display("[%0d]   churn %0d operations, %0d armed", cycle, n, armed_ids.size());
    end
    $display("FIGURE trig_churn_table_full %0d count limit 0", table_full_count);
    $display("FIGURE trig_tick_to_hit_churn %0d cycles limit %0d", max_tick_to_hit, HitLatency);
    if (table_full_count != 0)
      fail($sformatf("churn: %0d table_full at 75%% fill", table_full_count));
    if (max_tick_to_hit > HitLatency)
      fail($sformatf("churn: first hit %0d cycles after the last beat", max_tick_to_hit));
    foreach (armed_ids[i]) disarm(armed_ids[i], outcome, count);
    check_counts();
  endtask

  // Random commands and ticks against the model
  task automatic test_random(int operations);
    logic [31:0] instruments[8];
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test random, %0d operations", cycle, operations);
    foreach (instruments[i]) instruments[i] = $urandom();
    for (int n = 0; n < operations; n++) begin
      int choice = $urandom_range(99);
      int trg = $urandom_range(Triggers - 1);
      logic [31:0] instr = instruments[$urandom_range(7)];
      longint price = longint'($urandom_range(200)) - 100;
      if (choice < 30) begin
        arm(0, trg, $urandom_range(Templates - 1), instr, side_e'($urandom_range(1)),
            cond_e'($urandom_range(5)), price, $urandom_range(1, 4), spec_e'($urandom_range(1)), 1);
      end else if (choice < 40) begin
        arm(1, trg, $urandom_range(Templates - 1), ($urandom_range(3
            ) == 0) ? instruments[$urandom_range(7)] : triggers[trg].instr, side_e'($urandom_range(1
            )), cond_e'($urandom_range(5)), price, $urandom_range(1, 4), spec_e'($urandom_range(1)),
            1);
      end else if (choice < 55) begin
        if ($urandom_range(4) != 0) begin
          for (int k = 0; k < Triggers; k++) begin
            if (triggers[(trg+k)%Triggers].armed) begin
              trg = (trg + k) % Triggers;
              break;
            end
          end
        end
        disarm(trg, outcome, count);
      end else if (choice < 90) begin
        send_ticks($urandom_range(1, 3), instr, side_e'($urandom_range(1)), price, n);
        drain_hits();
      end else begin
        release_reports($urandom_range(4));
      end
      if (n % 500 == 0) begin
        drain_hits();
        check_counts();
        $display("[%0d]   random %0d operations, %0d hits", cycle, n, hits_seen);
      end
    end
    drain_hits();
    release_reports();
    for (int i = 0; i < Triggers; i++) if (triggers[i].armed) disarm(i, outcome, count);
    check_counts();
  endtask

  // DR-6: generation wrap with a stale trigger
  task automatic test_generation_wrap();
    int sid = 1 % Sessions;
    int tmpl = 1 % Templates;
    int trg = 5 % Triggers;
    logic [31:0] instr = 32'h0066_0000;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test generation wrap on session %0d", cycle, sid);
    arm(0, trg, tmpl, instr, SIDE_BID, COND_ANY, 0, 3);
    for (int k = 0; k < (1 << GenW) - 1; k++) begin
      install_session(sid, 1'b0);
      install_session(sid, 1'b1);
      wait_cycles(2);
      check_counts();
    end
    if (!gen.install_block[sid]) fail("install_block not set before a wrap");
    // The stale trigger is refused with reason session and freed
    send_tick(instr, SIDE_BID, 0, 1);
    drain_hits();
    release_reports();
    wait_cycles(20);
    if (gen.install_block[sid]) fail("install_block still set after the stale trigger was freed");
    disarm(trg, outcome, count);
    check_counts();
  endtask

  // DR-7: template busy while a reserved fire waits
  task automatic test_template_busy();
    int tmpl = 3 % Templates;
    int trg = 6 % Triggers;
    logic [31:0] instr = 32'h0088_0000;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test template busy with a reserved fire", cycle);
    arm(0, trg, tmpl, instr, SIDE_ASK, COND_ANY, 0, 5);
    if (!binding.tmpl_busy[tmpl]) fail("template not busy with an armed trigger");
    send_tick(instr, SIDE_ASK, 0, 1);
    drain_hits();
    disarm(trg, outcome, count);
    wait_cycles(4);
    if (!binding.tmpl_busy[tmpl]) fail("template not busy while a reserved fire waits");
    check_counts();
    release_reports();
    wait_cycles(2);
    if (binding.tmpl_busy[tmpl]) fail("template still busy after its fire was reported");
    check_counts();
  endtask

  // Ticks held while the slots cannot take another tick's hits
  task automatic test_hold();
    logic [31:0] instr = 32'h0099_0000;
    int trg0 = 7 % Triggers;
    int trg1 = 8 % Triggers;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test full hit slots hold ticks", cycle);
    arm(0, trg0, 0, instr, SIDE_BID, COND_ANY, 0, 200);
    arm(0, trg1, 1 % Templates, instr, SIDE_BID, COND_ANY, 0, 200);
    sink_stall = 1;
    sent = 0;
    holds = 0;
    fork
      begin
        for (int k = 0; k < 8; k++) send_tick(instr, SIDE_BID, 0, k);
        sent = 1;
      end
      begin
        repeat (60) begin
          @(negedge clk);
          if (tick.tvalid && !tick.tready) holds++;
        end
        @(posedge clk);
        sink_stall = 0;
        // Report fires so the unit has room for more fires out
        while (!sent) begin
          wait_cycles(20);
          release_reports();
        end
      end
    join
    if (holds == 0) fail("ticks were never held with the hit slots full");
    drain_hits();
    release_reports();
    disarm(trg0, outcome, count);
    disarm(trg1, outcome, count);
    check_counts();
  endtask

  // Instrument whose two buckets are given, searched from a start value
  function automatic logic [31:0] instr_in(int bucket0, int bucket1, ref logic [31:0] next);
    while (bucket_of(0, next) != bucket0 || bucket_of(1, next) != bucket1) next++;
    next++;
    return next - 1;
  endfunction

  // MODIFY into two full buckets, with the old place in bank 0 at the number of the
  // residents' bank 1 bucket; the move scan must not count that place as free in bank 1
  task automatic test_move_scan(int rounds);
    $display("[%0d] test move scan with the old place in the other bank, %0d rounds", cycle,
             rounds);
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] next = 32'h0071_0000 + 32'(round) * 32'h0100_0000;
      logic [31:0] family[$];
      logic [31:0] moved_from;
      logic [31:0] moved_to;
      int bucket0 = bucket_of(0, next);
      int bucket1 = bucket_of(1, next);
      int mover = 2 * Ways;

      // Fill bank 0 bucket X and bank 1 bucket Y with one family
      while (bucket0 == bucket1) begin
        next++;
        bucket0 = bucket_of(0, next);
        bucket1 = bucket_of(1, next);
      end
      for (int k = 0; k < 2 * Ways; k++) family.push_back(instr_in(bucket0, bucket1, next));
      moved_to = instr_in(bucket0, bucket1, next);
      next = 32'h0072_0000 + 32'(round) * 32'h0100_0000;
      moved_from = instr_in(bucket1, bucket1, next);
      $display("[%0d]   round %0d: buckets %0d and %0d, mover 0x%08x to 0x%08x", cycle, round,
               bucket0, bucket1, moved_from, moved_to);
      foreach (family[k]) begin
        arm(0, k, k % Templates, family[k], SIDE_BID, COND_ANY, 0, 1);
      end

      // Place the mover in bank 0 bucket Y, then move it into the full buckets
      arm(0, mover, mover % Templates, moved_from, SIDE_BID, COND_ANY, 0, 1);
      arm(1, mover, mover % Templates, moved_to, SIDE_BID, COND_ANY, 0, 1);

      // Tick each instrument; every trigger must hit exactly once
      for (int trg = 0; trg <= mover; trg++) begin
        if (triggers[trg].armed) begin
          send_tick(triggers[trg].instr, triggers[trg].side, 0, trg);
          drain_hits();
          release_reports();
        end
      end
      for (int trg = 0; trg <= mover; trg++) begin
        if (triggers[trg].armed) fail($sformatf("trigger %0d still armed after its hit", trg));
      end
      check_counts();
    end
  endtask

  // Ticks back to back while commands arrive as fast as they are taken.
  // Commands work on other instruments that share the ticked rows, so the
  // hits do not depend on where a command falls between two ticks.
  int update_holds;
  bit update_window;
  bit ticks_done;

  always @(negedge clk) begin
    if (!rst && update_window && tick.tvalid && !tick.tready) update_holds++;
  end

  task automatic test_update_rate(int ticks);
    logic [31:0] next = 32'h00c0_0000;
    logic [31:0] instr;
    logic [31:0] family[$];
    int hot = 0;
    int hot_fires = ticks / 2;
    int pool[$];
    int commands = 0;
    int start_cycle;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test %0d ticks back to back with commands at full rate", cycle, ticks);
    instr = next;
    next++;
    for (int k = 0; k < 6; k++) begin
      family.push_back(instr_in(bucket_of(0, instr), bucket_of(1, instr), next));
    end
    for (int i = 0; i < Triggers; i++) begin
      if (i != hot && !triggers[i].armed) pool.push_back(i);
    end
    // Fill both rows first, so that the ticked trigger starts in the CAM and
    // drain moves take it back into the rows while ticks hit it
    for (int k = 0; k < 2 * Ways && k < pool.size(); k++) begin
      arm(0, pool[k], k % Templates, family[k%family.size()], SIDE_ASK, COND_ANY, 0, 1);
    end

    // One hit a tick at most, which the hit path drains as fast as ticks come
    arm(0, hot, 0, instr, SIDE_BID, COND_ANY, 0, hot_fires);
    sink_ready_percent = 100;
    update_holds = 0;
    ticks_done = 0;
    update_window = 1;
    start_cycle = cycle;
    fork
      begin
        send_ticks(ticks, instr, SIDE_BID, 0, 1000);
        ticks_done = 1;
      end
      begin
        while (!ticks_done) begin
          int trg = pool[$urandom_range(pool.size()-1)];
          logic [31:0] target = family[$urandom_range(family.size()-1)];
          int choice = $urandom_range(2);
          if (choice == 0 || !triggers[trg].armed) begin
            if (triggers[trg].armed) disarm(trg, outcome, count);
            else
              arm(0, trg, $urandom_range(Templates - 1), target, side_e'($urandom_range(1)),
                  COND_ANY, 0, $urandom_range(1, 4), SPEC_HEADER, 1);
          end else if (choice == 1) begin
            arm(1, trg, $urandom_range(Templates - 1), target, side_e'($urandom_range(1)),
                cond_e'($urandom_range(5)), 5, $urandom_range(1, 4), SPEC_NONE, 1);
          end else begin
            disarm(trg, outcome, count);
          end
          commands++;
          // Leave the update unit idle now and then, which is when drain moves run
          if ($urandom_range(3) == 0) wait_cycles(12);
        end
      end
      begin
        while (!ticks_done) begin
          wait_cycles(16);
          release_reports();
        end
      end
    join
    update_window = 0;
    $display("[%0d]   %0d ticks and %0d commands in %0d cycles", cycle, ticks, commands,
             cycle - start_cycle);
    $display("FIGURE trig_update_tick_holds %0d cycles limit 0", update_holds);
    if (update_holds != 0) fail($sformatf("ticks held %0d cycles beside updates", update_holds));
    drain_hits();
    release_reports();
    if (fires_total[hot] != hot_fires) begin
      fail($sformatf("trigger %0d fired %0d times, armed for %0d", hot, fires_total[hot], hot_fires
           ));
    end
    sink_ready_percent = 70;
    foreach (pool[i]) if (triggers[pool[i]].armed) disarm(pool[i], outcome, count);
    check_counts();
  endtask

  // DISARM of a trigger that back-to-back ticks keep hitting: the count it
  // reports is every hit that ever comes, and none comes after
  task automatic test_disarm_stream(int shift);
    logic [31:0] instr = 32'h00d0_0000 + 32'(shift);
    cmd_disarm_t word;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test DISARM into back-to-back ticks, shift %0d", cycle, shift);
    stream_trg = 2 % Triggers;
    arm(0, stream_trg, 0, instr, SIDE_ASK, COND_ANY, 0, 200);
    sink_ready_percent = 100;
    stream_hits = 0;
    stream_watch = 1;
    fork
      send_ticks(40, instr, SIDE_ASK, 0, 1);
      begin
        wait_cycles(20 + shift);
        word = '0;
        word.opcode = OP_DISARM;
        word.words = 8'd1;
        word.tag = 16'hd15a;
        word.trg = trg_t'(stream_trg);
        do_command(128'(word), '0, 1, race_status, race_detail);
      end
    join
    outcome = disarm_outcome_e'(race_detail[1:0]);
    count   = int'(race_detail[15:8]);
    if (race_status != ST_OK) fail("DISARM into ticks failed");
    wait_cycles(60);
    stream_watch = 0;
    expected.delete();
    $display("[%0d]   %0d hits, DISARM %s with %0d outstanding", cycle, stream_hits,
             outcome.name(), count);
    if (outcome != DISARM_LOST || count != stream_hits) begin
      fail($sformatf(
           "DISARM into ticks: %s with %0d outstanding, %0d hits came",
           outcome.name(),
           count,
           stream_hits
           ));
    end
    triggers[stream_trg].armed = 0;
    triggers[stream_trg].outstanding = stream_hits;
    fires_total[stream_trg] = stream_hits;
    sink_ready_percent = 70;
    release_reports();
    check_counts();
  endtask

  // Raw DISARM that leaves the model alone
  task automatic disarm_raw(int trg);
    cmd_disarm_t word;
    word = '0;
    word.opcode = OP_DISARM;
    word.words = 8'd1;
    word.tag = 16'hd15b;
    word.trg = trg_t'(trg);
    do_command(128'(word), '0, 1, race_status, race_detail);
  endtask

  // An ARM into two full buckets moves a fires=2 trigger to its other
  // bucket while a tick hits it; the trigger must fire exactly twice
  task automatic test_displace_race(int spacing);
    logic [31:0] next = 32'h0e00_0000 + 32'(spacing) * 32'h0001_0000;
    logic [31:0] own;
    logic [31:0] newcomer;
    logic [31:0] filler;
    int base = Triggers / 2;
    int mover = base;
    $display("[%0d] test ARM displacement with a tick %0d cycles after it", cycle, spacing);
    own = next;
    newcomer = instr_in(bucket_of(0, own), (bucket_of(1, own) + 1) % Buckets, next);
    filler = instr_in((bucket_of(0, own) + 1) % Buckets, bucket_of(1, newcomer), next);
    arm(0, mover, 0, own, SIDE_BID, COND_ANY, 0, 2);
    for (int i = 1; i <= 6; i++) arm(0, base + i, 0, own, SIDE_ASK, COND_ANY, 0, 1);
    for (int i = 7; i <= 14; i++) arm(0, base + i, 0, filler, SIDE_ASK, COND_ANY, 0, 1);
    sink_ready_percent = 100;
    stream_trg = mover;
    stream_hits = 0;
    stream_watch = 1;
    fork
      arm(0, base + 15, 1, newcomer, SIDE_ASK, COND_ANY, 0, 1);
      begin
        wait_cycles(spacing);
        send_tick(own, SIDE_BID, 0, 1);
      end
    join
    for (int k = 0; k < 2; k++) begin
      wait_cycles(30);
      send_tick(own, SIDE_BID, 0, 2 + k);
    end
    wait_cycles(40);
    if (stream_hits != 2)
      fail($sformatf("moved trigger fired %0d times, armed for 2", stream_hits));
    for (int i = 0; i <= 15; i++) begin
      if (i > 0) disarm_raw(base + i);
      triggers[base+i].armed = 0;
      fires_total[base+i] = 0;
    end
    wait_cycles(20);
    stream_watch = 0;
    expected.delete();
    sink_ready_percent = 70;
    release_reports();
    foreach (triggers[i]) triggers[i].outstanding = 0;
    check_counts();
  endtask

  // Rate limit and kill
  task automatic test_rate_kill();
    int sid = 2 % Sessions;
    int tmpl = 2 % Templates;
    int trg = 9 % Triggers;
    logic [31:0] instr = 32'h00aa_0000;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test rate limit and kill", cycle);
    install_session(sid, 1'b0);
    install_session(sid, 1'b1, 2, 60000);
    arm(0, trg, tmpl, instr, SIDE_ASK, COND_ANY, 0, 6);
    for (int k = 0; k < 3; k++) begin
      send_tick(instr, SIDE_ASK, 0, k);
      drain_hits();
    end
    kill_sess[sid] = 1'b1;
    send_tick(instr, SIDE_ASK, 0, 5);
    drain_hits();
    kill_sess[sid] = 1'b0;
    kill_all = 1'b1;
    send_tick(instr, SIDE_ASK, 0, 6);
    drain_hits();
    kill_all = 1'b0;
    release_reports();
    disarm(trg, outcome, count);

    // A bucket of one fire against three hits of one tick: the last two are
    // refused in arming order at the output, held there by a slow sink
    sink_ready_percent = 30;
    for (int round = 0; round < 4; round++) begin
      install_session(sid, 1'b0);
      install_session(sid, 1'b1, 1, 60000);
      for (int k = 0; k < 3; k++)
      arm(0, (12 + k) % Triggers, tmpl, instr + 1, SIDE_ASK, COND_ANY, 0, 1);
      send_tick(instr + 1, SIDE_ASK, 0, 10 + round);
      drain_hits();
      release_reports();
    end
    sink_ready_percent = 70;
    install_session(sid, 1'b0);
    install_session(sid, 1'b1);
    check_counts();
  endtask

  // First hit of one trigger, counted from the last beat of its tick
  int watch_trg = -1;
  int watch_beat_cycle;
  int watch_latency;
  always @(negedge clk) begin
    if (!rst && watch_trg >= 0 && watch_latency < 0 && hit.valid && hit.trg == trg_t'(watch_trg))
      watch_latency = int'(cycle) - watch_beat_cycle;
  end

  // Send one tick with no gap between its beats and record its last beat
  task automatic drive_tick(logic [31:0] instr, longint qty, output bit held);
    tick_beat0_t beat0;
    tick_beat1_t beat1;
    beat0 = '0;
    beat0.instr = instr;
    beat0.side = SIDE_ASK;
    beat1 = '0;
    beat1.qty = qty;
    beat1.feed_seq = 32'(qty);
    beat1.feed_time = cycle;
    held = 1'b0;
    tick.tdata = 128'(beat0);
    tick.tlast = 1'b0;
    tick.tvalid = 1'b1;
    while (!tick.tready) begin
      held = 1'b1;
      @(negedge clk);
    end
    @(negedge clk);
    tick.tdata = 128'(beat1);
    tick.tlast = 1'b1;
    while (!tick.tready) begin
      held = 1'b1;
      @(negedge clk);
    end
    watch_beat_cycle = int'(cycle);
    @(negedge clk);
    tick.tvalid = 1'b0;
    model_tick(instr, SIDE_ASK, 0, qty);
  endtask

  // A tick whose hits are all refused, by kill or by a stale session, and a
  // tick on another session whose last beat follows by as many cycles as the
  // first tick has hits. The second tick's first hit must come as soon as
  // that of the same tick alone.
  task automatic test_refused_ahead();
    int refused_sid = 1 % Sessions;
    int other_sid = 3 % Sessions;
    int refused_count = (Triggers - 1 < 4) ? Triggers - 1 : 4;
    logic [31:0] refused_instr = 32'h00ac_0000;
    logic [31:0] other_instr = 32'h00ad_0000;
    int other_trg = (20 + refused_count) % Triggers;
    int lone_latency;
    int worst = 0;
    bit held;
    $display("[%0d] test refused hits ahead of a later tick, %0d hits", cycle, refused_count);
    sink_ready_percent = 100;
    wait_cycles(2);
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < refused_count; k++)
      arm(0, (20 + k) % Triggers, refused_sid, refused_instr, SIDE_ASK, COND_ANY, 0,
          (round < 2) ? 1 : 3);
      arm(0, other_trg, other_sid, other_instr, SIDE_ASK, COND_ANY, 0, 2);

      // The later tick alone
      watch_trg = other_trg;
      watch_latency = -1;
      @(negedge clk);
      drive_tick(other_instr, 300 + round, held);
      drain_hits();
      lone_latency = watch_latency;

      // Refuse every hit of the first tick, then send both
      if (round % 2 == 0) kill_sess[refused_sid] = 1'b1;
      else install_session(refused_sid, 1'b0);
      wait_cycles(4);
      watch_latency = -1;
      @(negedge clk);
      drive_tick(refused_instr, 310 + round, held);
      repeat (refused_count - 2) @(negedge clk);
      drive_tick(other_instr, 320 + round, held);
      if (held) fail("the later tick was held at the tick port");
      drain_hits();
      kill_sess[refused_sid] = 1'b0;
      if (round % 2 == 1) install_session(refused_sid, 1'b1);
      $display(
          "[%0d] round %0d: first hit %0d cycles after the last beat behind %0d refusals, %0d alone",
          cycle, round, watch_latency, refused_count, lone_latency);
      if (watch_latency != lone_latency || watch_latency > HitLatency)
        fail($sformatf(
             "tick behind refusals: first hit after %0d cycles, alone after %0d",
             watch_latency,
             lone_latency
             ));
      if (watch_latency > worst) worst = watch_latency;
      watch_trg = -1;
      release_reports();
      for (int k = 0; k < refused_count; k++) begin
        disarm_outcome_e outcome;
        int count;
        if (triggers[(20+k)%Triggers].armed) disarm((20 + k) % Triggers, outcome, count);
      end
    end
    $display("FIGURE trig_tick_to_hit_behind_refusals %0d cycles limit %0d", worst, HitLatency);
    sink_ready_percent = 70;
    check_counts();
  endtask

  // Drive one beat and wait until it is taken
  task automatic drive_beat(logic [127:0] data, bit last);
    @(negedge clk);
    tick.tdata  = data;
    tick.tlast  = last;
    tick.tvalid = 1'b1;
    while (!tick.tready) @(negedge clk);
    @(negedge clk);
    tick.tvalid = 1'b0;
    tick.tlast  = 1'b0;
  endtask

  // A beat 0 with tlast is dropped, and a beat 1 without tlast ends its tick
  task automatic test_tick_framing();
    logic [31:0] instr = 32'h00f5_0000;
    int trg = 11 % Triggers;
    tick_beat0_t beat0;
    tick_beat1_t beat1;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test tick framing by tlast", cycle);
    arm(0, trg, 0, instr, SIDE_BID, COND_ANY, 0, 255);
    send_tick(instr, SIDE_BID, 0, 1);
    drain_hits();

    // Send a lone beat 0 with tlast, which must match nothing
    beat0 = '0;
    beat0.instr = instr;
    beat0.side = SIDE_BID;
    $display("[%0d]   lone beat 0 with tlast, then two ticks", cycle);
    hits_seen = 0;
    drive_beat(128'(beat0), 1'b1);
    wait_cycles(20);
    if (hits_seen != 0) fail($sformatf("a beat 0 with tlast gave %0d hits", hits_seen));

    // Send two whole ticks, which must both hit with their own quantities
    send_ticks(2, instr, SIDE_BID, 0, 100);
    drain_hits();

    // Send a tick whose beat 1 has no tlast, then a whole one
    $display("[%0d]   beat 1 without tlast, then a tick", cycle);
    beat1 = '0;
    beat1.qty = 200;
    beat1.feed_seq = 32'd200;
    drive_beat(128'(beat0), 1'b0);
    drive_beat(128'(beat1), 1'b0);
    model_tick(instr, SIDE_BID, 0, 200);
    send_tick(instr, SIDE_BID, 0, 201);
    drain_hits();
    release_reports();
    disarm(trg, outcome, count);
    check_counts();
  endtask

  // Ticks wait while CTRL.enable is 0
  task automatic test_enable_hold();
    logic [31:0] instr = 32'h00e7_0000;
    int trg = 12 % Triggers;
    tick_beat0_t beat0;
    tick_beat1_t beat1;
    disarm_outcome_e outcome;
    int count;
    int ready_cycles;
    $display("[%0d] test ticks held while CTRL.enable is 0", cycle);
    arm(0, trg, 0, instr, SIDE_BID, COND_ANY, 0, 20);
    ticks_enable = 0;
    wait_cycles(100);
    beat0 = '0;
    beat0.instr = instr;
    beat0.side = SIDE_BID;
    hits_seen = 0;
    ready_cycles = 0;
    @(negedge clk);
    tick.tdata  = 128'(beat0);
    tick.tlast  = 1'b0;
    tick.tvalid = 1'b1;
    repeat (200) begin
      if (tick.tready) ready_cycles++;
      @(negedge clk);
    end
    if (ready_cycles != 0 || hits_seen != 0) begin
      fail($sformatf(
           "tready high in %0d cycles while CTRL.enable is 0, %0d hits", ready_cycles, hits_seen));
    end
    ticks_enable = 1;
    while (!tick.tready) @(negedge clk);
    @(negedge clk);
    beat1 = '0;
    beat1.qty = 7;
    beat1.feed_seq = 32'd7;
    tick.tdata = 128'(beat1);
    tick.tlast = 1'b1;
    while (!tick.tready) @(negedge clk);
    @(negedge clk);
    tick.tvalid = 1'b0;
    model_tick(instr, SIDE_BID, 0, 7);
    drain_hits();

    // A tick whose beat 0 is in keeps its beat 1 when the enable drops
    $display("[%0d]   enable dropped between the beats", cycle);
    drive_beat(128'(beat0), 1'b0);
    ticks_enable = 0;
    @(negedge clk);
    beat1.qty = 8;
    beat1.feed_seq = 32'd8;
    tick.tdata = 128'(beat1);
    tick.tlast = 1'b1;
    tick.tvalid = 1'b1;
    if (!tick.tready) fail("beat 1 held while CTRL.enable is 0");
    @(negedge clk);
    tick.tvalid = 1'b0;
    model_tick(instr, SIDE_BID, 0, 8);
    drain_hits();
    ticks_enable = 1;
    release_reports();
    disarm(trg, outcome, count);
    check_counts();
  endtask

  // Place code of the ARM completion detail
  function automatic logic [63:0] bank_place(int bank, int bucket, int way);
    logic [63:0] code;
    code = '0;
    code[14] = 1'(bank);
    code[13:2] = 12'(bucket);
    code[1:0] = 2'(way);
    return code;
  endfunction

  function automatic logic [63:0] cam_place(int index);
    logic [63:0] code;
    code = '0;
    code[63] = 1'b1;
    code[15] = 1'b1;
    code[14:0] = 15'(index);
    return code;
  endfunction

  // Two triggers with one fire each hold one way of each bucket of their
  // instrument. An ARM offered some cycles before the tick that exhausts
  // them takes way 0 of bank 0 when it enters after that tick, and way 1 of
  // bank 0 when it enters before it (it is hit by the tick then).
  task automatic test_exhaust_then_arm(int spacing);
    logic [31:0] own = 32'h0f00_0000 + 32'(spacing) * 32'h0000_0100;
    int base = Triggers / 2 + 20;
    int newcomer = base + 2;
    int bucket0 = bucket_of(0, own);
    int bucket1 = bucket_of(1, own);
    logic [63:0] want;
    cmd_arm_w1_t word1;
    $display("[%0d] test ARM %0d cycles ahead of a tick that exhausts its buckets", cycle, spacing);
    place_check = 1;
    place_want  = bank_place(0, bucket0, 0);
    arm(0, base, 0, own, SIDE_ASK, COND_ANY, 0, 1);
    place_want = bank_place(1, bucket1, 0);
    arm(0, base + 1, 1 % Templates, own, SIDE_ASK, COND_ANY, 0, 1);
    place_check = 0;
    sink_ready_percent = 100;
    stream_trg = newcomer;
    stream_hits = 0;
    stream_watch = 1;
    word1 = '0;
    tag_next++;
    fork
      do_command(arm_word0(
                 0, newcomer, 2 % Templates, own, SIDE_ASK, COND_ANY, 1, SPEC_HEADER, tag_next),
                 128'(word1), 2, race_status, race_detail);
      begin
        wait_cycles(spacing);
        send_tick(own, SIDE_ASK, 0, 1);
      end
    join
    wait_cycles(20);
    if (race_status != ST_OK) fail($sformatf("ARM status %s", race_status.name()));
    want = (stream_hits != 0) ? bank_place(0, bucket0, 1) : bank_place(0, bucket0, 0);
    $display("[%0d]   newcomer hit %0d, placed at %0h", cycle, stream_hits, race_detail[15:0]);
    if (race_detail[63] != want[63] || race_detail[15:0] != want[15:0]) begin
      fail($sformatf(
           "ARM after the tick placed at %0h, rule gives %0h", race_detail[15:0], want[15:0]));
    end
    model_stamp++;
    if (stream_hits == 0) disarm_raw(newcomer);
    for (int i = 0; i <= 2; i++) begin
      triggers[base+i].armed = 0;
      fires_total[base+i] = 0;
    end
    wait_cycles(20);
    stream_watch = 0;
    expected.delete();
    sink_ready_percent = 70;
    release_reports();
    foreach (triggers[i]) triggers[i].outstanding = 0;
    check_counts();
  endtask

  // Two instruments with full buckets and two CAM entries each. A way that
  // frees in the second instrument's bucket must take its lower CAM entry.
  task automatic test_drain_lowest(int delay);
    logic [31:0] next = 32'h0d00_0000 + 32'(delay) * 32'h0001_0000;
    logic [31:0] first;
    logic [31:0] second;
    int base = Triggers / 2 + 40;
    int bucket0;
    int bucket1;
    disarm_outcome_e outcome;
    int count;
    $display("[%0d] test drain of the lowest CAM entry that fits, %0d cycles", cycle, delay);
    first = next;
    bucket0 = bucket_of(0, first);
    bucket1 = bucket_of(1, first);
    second = instr_in((bucket0 + 1) % Buckets, (bucket1 + 1) % Buckets, next);
    place_check = 1;
    for (int i = 0; i < Ways; i++) begin
      place_want = bank_place(0, bucket0, i);
      arm(0, base + 2 * i, 0, first, SIDE_BID, COND_ANY, 0, 5);
      place_want = bank_place(1, bucket1, i);
      arm(0, base + 2 * i + 1, 0, first, SIDE_BID, COND_ANY, 0, 5);
    end
    for (int i = 0; i < Ways; i++) begin
      place_want = bank_place(0, (bucket0 + 1) % Buckets, i);
      arm(0, base + 2 * Ways + 2 * i, 0, second, SIDE_BID, COND_ANY, 0, 5);
      place_want = bank_place(1, (bucket1 + 1) % Buckets, i);
      arm(0, base + 2 * Ways + 2 * i + 1, 0, second, SIDE_BID, COND_ANY, 0, 5);
    end
    for (int i = 0; i < 4; i++) begin
      place_want = cam_place(i);
      arm(0, base + 4 * Ways + i, 0, (i < 2) ? first : second, SIDE_BID, COND_ANY, 0, 5);
    end
    place_check = 0;

    // Free way 2 of the second instrument's bank 0 bucket
    wait_cycles(delay);
    disarm(base + 2 * Ways + 4, outcome, count);
    wait_cycles(40);
    if (dut.cam_valid[3:0] != 4'b1011) begin
      fail($sformatf("drain left CAM entries %b, rule gives 1011", dut.cam_valid[3:0]));
    end
    for (int i = 0; i < 4 * Ways + 4; i++)
      if (triggers[base+i].armed) disarm(base + i, outcome, count);
    check_counts();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] instr = 32'h00bb_0000;
    $display("[%0d] test reset in mid-traffic", cycle);
    arm(0, 10 % Triggers, 0, instr, SIDE_BID, COND_ANY, 0, 50);
    fork
      begin
        for (int k = 0; k < 4; k++) send_tick(instr, SIDE_BID, 0, k);
      end
      wait_cycles(5);
    join_any
    disable fork;
    apply_reset();
    setup_sessions();
    arm(0, 10 % Triggers, 0, instr, SIDE_BID, COND_ANY, 0, 1);
    send_tick(instr, SIDE_BID, 0, 1);
    drain_hits();
    release_reports();
    check_counts();
  endtask

  // Count the table moves the tests reached
  int displacements;
  int drains;
  int cam_places;
  always @(negedge clk) begin
    if (!rst && dut.u_upd.state == dut.u_upd.E_COMMIT) begin
      if (dut.place_en == 2'b11) displacements++;
      if (dut.u_upd.kind == dut.u_upd.K_DRAIN) drains++;
      if (dut.place_en[0] && dut.place_loc[0].cam) cam_places++;
    end
  end

  initial begin
    int churn_operations;
    int random_operations;
    cycle = 0;
    errors = 0;
    hits_seen = 0;
    tag_next = 0;
    sink_ready_percent = 70;
    sink_stall = 0;
    kill_all = 0;
    kill_sess = '0;
    ticks_enable = 1;
    measure_latency = 0;
    max_tick_to_hit = 0;
    place_check = 0;
    stream_watch = 0;
    if (!$value$plusargs("churn=%d", churn_operations)) churn_operations = 4000;
    if (!$value$plusargs("random=%d", random_operations)) random_operations = 2000;
    $display(
        "tb_trig: %0d triggers, %0d buckets x %0d ways x 2 banks, %0d CAM entries, first draw %0d",
        Triggers, Buckets, Ways, CamEntries, $urandom_range(1000));
    apply_reset();
    setup_sessions();
    if ($test$plusargs("refused_ahead")) begin
      test_refused_ahead();
      $display("tb_trig: %0d hits checked, %0d errors", hits_seen, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if ($test$plusargs("move_scan")) begin
      test_move_scan(4);
      $display("tb_trig: %0d hits checked, %0d errors", hits_seen, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if ($test$plusargs("placement")) begin
      test_tick_framing();
      test_enable_hold();
      if (Buckets >= 4) begin
        for (int spacing = 0; spacing < 32; spacing++) test_exhaust_then_arm(spacing);
        for (int delay = 0; delay < 32; delay++) test_drain_lowest(delay);
      end
      $display("tb_trig: %0d hits checked, %0d errors", hits_seen, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    test_order();
    $display("FIGURE trig_tick_to_hit %0d cycles limit %0d", max_tick_to_hit, HitLatency);
    if (max_tick_to_hit > HitLatency)
      fail($sformatf("first hit %0d cycles after the last beat", max_tick_to_hit));
    for (int gap = 0; gap < 3; gap++) test_back_to_back(0, gap);
    test_back_to_back(1, 0);
    test_conditions();
    test_tick_framing();
    test_enable_hold();
    test_rearm_exhausted();
    for (int shift = 0; shift < 4; shift++) begin
      test_same_cycle(0, shift);
      test_same_cycle(1, shift);
    end
    test_drain_after_hit();
    test_template_busy();
    test_generation_wrap();
    test_hold();
    test_update_rate(400);
    // The stream keeps every hit unreported, which needs room for 20 fires out
    if (2 * Ways + CamEntries >= 20)
      for (int shift = 0; shift < 4; shift++) test_disarm_stream(shift);
    if (Buckets >= 4) for (int spacing = 0; spacing < 24; spacing++) test_displace_race(spacing);
    test_rate_kill();
    test_random(random_operations);
    test_churn(churn_operations);
    test_reset_mid_traffic();
    $display("tb_trig: %0d displacements, %0d drain moves, %0d CAM places", displacements, drains,
             cam_places);
    // One bucket a bank never spills into the CAM
    if (Buckets > 1 && (displacements == 0 || drains == 0 || cam_places == 0)) begin
      fail("a table move was never exercised");
    end
    $display("tb_trig: %0d hits checked, %0d errors", hits_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
