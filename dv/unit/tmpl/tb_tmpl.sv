// Template unit testbench

module tb_tmpl;
  import mz_pkg::*;
  import mz_ghash_pkg::FixBlockLead;
  import mz_ghash_pkg::RowLatency;

  `include "tmpl_model.svh"

  localparam int MaxCycles = 400000;
  localparam int Installed = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_done;
  ptp_t ptp_time;

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_cmd_if cmd ();
  mz_done_if done ();
  mz_hbuf_rd_if hbuf ();
  mz_bind_if binding ();
  mz_tpl_rd_if tpl_rd ();
  mz_ctr_if ctr ();
  mz_install_if install ();
  mz_gh_tmpl_if gh_tmpl ();
  mz_gh_fix_if gh_fix ();
  mz_prep_if prep ();

  // Requests as the driver offers them: each is prepared under the next
  // prepare ID and then asked for by that ID
  logic req_valid;
  logic req_ready;
  tmpl_t req_tmpl;
  sid_t req_sid;
  tick_t req_tick;
  ctr_ahead_t req_ctr_ahead;
  logic req_tls;
  rec_t req_rec;
  logic req_alt;

  // Half of the requests are TLS fires, whose patched blocks are checked against
  // the model's payload. Precompute row reads run in some phases.
  assign gh_fix.ready = 1'b1;

  mz_tmpl dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_time),
      .cmd(cmd),
      .done(done),
      .hbuf(hbuf),
      .binding(binding),
      .prep(prep),
      .tpl_rd(tpl_rd),
      .ctr(ctr),
      .install(install),
      .gh_tmpl(gh_tmpl),
      .gh_fix(gh_fix)
  );

  always #1 clk = ~clk;

  // Prepare IDs in turn. An ID is used again only once the payload facts of
  // its last request are in.
  typedef struct {
    prep_id_t id;
    tmpl_t tmpl;
    sid_t sid;
  } tb_prep_t;

  prep_id_t prep_next = '0;
  int prep_busy = 0;
  tb_prep_t prep_wait_q[$];

  assign prep.valid = req_valid && (prep_busy < PrepIds);
  assign prep.id = prep_next;
  assign prep.sid = req_sid;
  assign prep.tmpl = req_tmpl;
  assign prep.tick = req_tick;
  assign prep.ctr_ahead = req_ctr_ahead;
  assign prep.tls = req_tls;
  assign prep.rec = req_rec;
  assign prep.alt = req_alt;
  assign req_ready = prep.ready && (prep_busy < PrepIds);

  // The count and the next ID change after the edge, so that the request
  // offered in this cycle is the one the design takes
  always @(posedge clk) begin
    if (rst) begin
      prep_next <= '0;
      prep_busy <= 0;
      prep_wait_q.delete();
    end else begin
      if (tpl_rd.req_valid && tpl_rd.req_ready) void'(prep_wait_q.pop_front());
      if (prep.valid && prep.ready) begin
        prep_wait_q.push_back('{id: prep.id, tmpl: prep.tmpl, sid: prep.sid});
        prep_next <= prep_next + 1'b1;
      end
      prep_busy <= prep_busy + int'(prep.valid && prep.ready) - int'(tpl_rd.info_valid);
    end
  end

  // Ask for the oldest preparation once it has been reported taken
  always @(negedge clk) begin
    tpl_rd.req_valid <= (prep_wait_q.size() != 0) && !rst;
    if (prep_wait_q.size() != 0) begin
      tpl_rd.req_id   <= prep_wait_q[0].id;
      tpl_rd.req_tmpl <= prep_wait_q[0].tmpl;
      tpl_rd.req_sid  <= prep_wait_q[0].sid;
    end
  end

  tmpl_model model = new(CfgSessions, CfgTemplates, CfgHostBufBytes);
  int errors = 0;
  longint cycle = 0;

  // PTP time: normal pace, fast pace, or held for a jump
  bit [47:0] ptp_sec;
  bit [31:0] ptp_ns;
  int ptp_ps;
  assign ptp_time = {ptp_sec, ptp_ns};

  // A request patches the PTP time of three cycles before it
  ptp_t ptp_past[3];
  always @(posedge clk) ptp_past <= '{ptp_time, ptp_past[0], ptp_past[1]};

  task automatic ptp_step();
    int add_ns;
    ptp_ps += 1739;
    add_ns = ptp_ps / 1000;
    ptp_ps = ptp_ps % 1000;
    ptp_ns += add_ns;
    if (ptp_ns >= 1_000_000_000) begin
      ptp_ns -= 1_000_000_000;
      ptp_sec += 1;
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    ptp_step();
  end

  // Microsecond steps of the PTP time, found from the driven value alone,
  // and the cycles in which a probing request waits
  longint us_step_cycle = -1;
  bit [31:0] us_last = 0;
  bit step_probe = 0;
  int probe_waits = 0;
  bit [15:0] probe_offsets = '0;

  always @(posedge clk) begin
    int offset;
    if (ptp_ns / 1000 != us_last) us_step_cycle = cycle;
    us_last = ptp_ns / 1000;
    offset  = int'(cycle - us_step_cycle);
    if (step_probe && req_valid && !rst) begin
      if (!req_ready) begin
        probe_waits++;
      end else if (offset >= 0 && offset < 16) begin
        probe_offsets[offset] = 1'b1;
      end
    end
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("ERROR: watchdog after %0d cycles", MaxCycles);
    $display("tb_tmpl: req_valid %b req_ready %b queued %0d owed %0d/%0d data_valid %b ready %b",
             req_valid, req_ready, fire_q.size(), info_q.size(), data_q.size(), tpl_rd.data_valid,
             tpl_rd.data_ready);
    $display("tb_tmpl: init_done %b cmd valid %b ready %b done valid %b ready %b", init_done,
             cmd.valid, cmd.ready, done.valid, done.ready);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // Precompute row reader: random requests on the templates in row_tmpls, each
  // granted row checked against the model's body RowLatency cycles later
  typedef struct {
    int tmpl;
    int index;
    longint due;
  } row_read_t;

  bit rows_on = 0;
  int row_tmpls[$];
  row_read_t row_reads[$];
  int rows_checked = 0;
  int row_wait = 0;
  int row_wait_max = 0;
  logic row_req;
  tmpl_t row_tmpl;
  logic [1:0] row_index;

  assign gh_tmpl.row_req   = row_req;
  assign gh_tmpl.row_tmpl  = row_tmpl;
  assign gh_tmpl.row_index = row_index;

  initial begin
    row_req   = 1'b0;
    row_tmpl  = '0;
    row_index = '0;
  end

  always @(negedge clk) begin
    if (rst) begin
      row_req <= 1'b0;
    end else if (row_req && !gh_tmpl.row_gnt) begin
      row_wait++;
      if (row_wait > row_wait_max) row_wait_max = row_wait;
    end else if (rows_on && row_tmpls.size() != 0 && $urandom_range(0, 2) != 0) begin
      row_req   <= 1'b1;
      row_tmpl  <= tmpl_t'(row_tmpls[$urandom_range(0, row_tmpls.size()-1)]);
      row_index <= 2'($urandom_range(0, 3));
      row_wait = 0;
    end else begin
      row_req <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst && row_req && gh_tmpl.row_gnt)
      row_reads.push_back('{tmpl: int'(row_tmpl), index: int'(row_index), due: cycle + RowLatency
                          });
    while (row_reads.size() != 0 && row_reads[0].due == cycle) begin
      row_read_t read = row_reads.pop_front();
      for (int b = 0; b < 64; b++) begin
        int pos = 64 * read.index + b;
        if (pos < model.body[read.tmpl].size() &&
            gh_tmpl.row_data[8*b+:8] !== model.body[read.tmpl][pos])
          fail($sformatf(
               "template %0d row %0d byte %0d: read %02h, expected %02h",
               read.tmpl,
               read.index,
               b,
               gh_tmpl.row_data[8*b+:8],
               model.body[read.tmpl][pos]
               ));
      end
      rows_checked++;
    end
  end

  // Host transmit buffer model, random grants
  byte unsigned hbuf_mem[CfgHostBufBytes];
  bit hbuf_allow;
  logic [1:0] hbuf_pipe_valid;
  logic [1:0][HbufAddrW-5:0] hbuf_pipe_addr;

  assign hbuf.gnt = hbuf.req && hbuf_allow;
  assign hbuf.rvalid = hbuf_pipe_valid[1];

  always_comb begin
    for (int b = 0; b < 16; b++)
    hbuf.rdata[b*8+:8] = hbuf_mem[(int'(hbuf_pipe_addr[1])*16+b)%CfgHostBufBytes];
  end

  always @(negedge clk) hbuf_allow <= ($urandom_range(0, 3) != 0);

  always @(posedge clk) begin
    hbuf_pipe_valid <= {hbuf_pipe_valid[0], hbuf.req && hbuf.gnt};
    hbuf_pipe_addr  <= {hbuf_pipe_addr[0], hbuf.addr};
  end

  // Completion acceptance and template use
  int done_ready_pct = 70;
  logic [CfgTemplates-1:0] tmpl_busy = '0;
  assign binding.tmpl_busy = tmpl_busy;
  always @(negedge clk) done.ready <= ($urandom_range(1, 100) <= done_ready_pct);

  // Payload acceptance
  int data_ready_pct = 100;
  int flush_pct = 0;
  int flushes = 0;
  tb_fire_t data_q[$];
  int beat_idx = 0;

  // Payload requests taken and not yet ended
  int pay_taken = 0;
  always @(posedge clk) begin
    if (rst) begin
      pay_taken = 0;
    end else begin
      if (tpl_rd.req_valid && tpl_rd.req_ready) pay_taken++;
      if (tpl_rd.data_flush || (tpl_rd.data_valid && tpl_rd.data_ready && tpl_rd.last)) pay_taken--;
    end
  end

  // Flush a request before any of its payload is taken, as an aborted fire does
  always @(negedge clk) begin
    if (!rst && flush_pct > 0 && pay_taken > 0 && beat_idx == 0 && $urandom_range(
            1, 100
        ) <= flush_pct) begin
      tpl_rd.data_flush <= 1'b1;
      tpl_rd.data_ready <= 1'b0;
    end else begin
      tpl_rd.data_flush <= 1'b0;
      tpl_rd.data_ready <= ($urandom_range(1, 100) <= data_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  typedef struct {
    longint cycle;
    job_id_t id;
    logic alt;
    tmpl_t tmpl;
    rec_t rec;
    tb_fire_t fire;
  } tb_fix_t;

  tb_fix_t fix_q[$];
  tb_fix_t fix_open_q[$];
  int blocks_checked = 0;

  // Patched blocks in ascending order, bytes past the body ignored
  task automatic check_blocks(tb_fix_t item);
    bit patched  [int];
    int rank = 0;
    foreach (model.patches[item.fire.tmpl][j]) begin
      tb_patch_t p = model.patches[item.fire.tmpl][j];
      for (int b = p.offset; b < p.offset + p.width; b++) patched[b/16] = 1;
    end
    for (int block = 0; block < 16; block++) begin
      if (!patched.exists(block)) continue;
      for (int q = 0; q < 16; q++) begin
        int pos = block * 16 + q;
        if (pos < item.fire.payload.size() && gh_fix.blocks[rank][8*q+:8] != item.fire.payload[pos])
          fail($sformatf(
               "template %0d patched block %0d byte %0d: %02h, expected %02h",
               item.fire.tmpl,
               block,
               q,
               gh_fix.blocks[rank][8*q+:8],
               item.fire.payload[pos]
               ));
      end
      rank++;
    end
    blocks_checked++;
  endtask

  tb_fire_t info_q[$];
  bit in_frame = 0;
  int fires_checked = 0;
  int bubbles = 0;
  int gap_cycles = 0;
  int max_gap = 0;
  bit measure_gap = 0;
  bit last_seen = 0;
  int cmd_status;
  int cmd_done_count = 0;
  bit bind_seen;
  tmpl_t bind_tmpl;
  sid_t bind_sid;
  ctr_mask_t bind_mask;
  logic [TmplLenW-1:0] bind_len;
  longint accept_cycle[$];
  int tod_last_second = 0;
  int tod_first_second = 0;
  bit [23:0] watch_hms = '1;
  int watch_hits = 0;
  int first_beat_latency = 0;

  always @(posedge clk) begin
    if (!rst) begin
      // Requests see commits of earlier cycles only
      if (req_valid && req_ready) begin
        tb_tick_t tick;
        int ahead[2];
        tb_fire_t expected;
        tick.instr = req_tick.instr;
        tick.side = req_tick.side;
        tick.price = req_tick.price;
        tick.qty = req_tick.qty;
        tick.feed_seq = req_tick.feed_seq;
        tick.feed_time = req_tick.feed_time;
        ahead[0] = req_ctr_ahead[0];
        ahead[1] = req_ctr_ahead[1];
        expected = model.fire(
          int'(req_tmpl),
          int'(req_sid),
          tick,
          ahead,
          tmpl_model::tod_bcd(
            ptp_past[2][79:32], ptp_past[2][31:0], cfg.tod_offset)
        );
        info_q.push_back(expected);
        data_q.push_back(expected);
        if (req_tls)
          fix_q.push_back('{cycle: cycle, id: job_id_t'(prep.id), alt: req_alt, tmpl: req_tmpl,
                          rec: req_rec, fire: expected});
        accept_cycle.push_back((data_q.size() == 1) ? cycle : -1);
        if (expected.tod[47:24] == 24'h235959) tod_last_second++;
        if (expected.tod[47:24] == 24'h000000) tod_first_second++;
        if (expected.tod[47:24] == watch_hms) watch_hits++;
      end

      if (ctr.valid) begin
        for (int c = 0; c < 2; c++) begin
          if (ctr.inc_mask[c]) model.counter[int'(ctr.sid)][c] += 1;
        end
      end

      // CTR_SET takes effect at dispatch
      if (cmd.valid && cmd.ready && cmd.words[0][7:0] == OP_CTR_SET) begin
        cmd_ctr_set_t set_cmd;
        set_cmd = cmd_ctr_set_t'(cmd.words[0]);
        if (int'(set_cmd.sid) < CfgSessions && set_cmd.ctr < 2)
          model.counter[int'(set_cmd.sid)][set_cmd.ctr] = set_cmd.value;
      end

      if (tpl_rd.info_valid) begin
        if (info_q.size() == 0) begin
          fail("info without a request");
        end else begin
          automatic tb_fire_t expected = info_q.pop_front();
          if (tpl_rd.info_len != TmplLenW'(expected.payload.size()))
            fail($sformatf(
                 "info_len %0d, expected %0d (template %0d)",
                 tpl_rd.info_len,
                 expected.payload.size(),
                 expected.tmpl
                 ));
          if (tpl_rd.info_sum != expected.sum)
            fail($sformatf(
                 "info_sum %04h, expected %04h (template %0d)",
                 tpl_rd.info_sum,
                 expected.sum,
                 expected.tmpl
                 ));
          if (tpl_rd.info_ctr_mask != expected.ctr_mask)
            fail($sformatf("info_ctr_mask %b, expected %b", tpl_rd.info_ctr_mask, expected.ctr_mask
                 ));
          if (tpl_rd.info_tod_bcd != expected.tod)
            fail($sformatf("info_tod_bcd %012h, expected %012h", tpl_rd.info_tod_bcd, expected.tod
                 ));
        end
      end

      // Corrections open a cycle after the request, blocks follow
      if (gh_fix.valid) begin
        if (fix_q.size() == 0 || fix_q[0].cycle + 1 != cycle) begin
          fail("GHASH correction without a TLS request a cycle before");
        end else begin
          if (gh_fix.id != fix_q[0].id || gh_fix.alt != fix_q[0].alt ||
              gh_fix.tmpl != fix_q[0].tmpl || gh_fix.rec != fix_q[0].rec)
            fail($sformatf("GHASH correction of template %0d: wrong request fields", fix_q[0].tmpl
                 ));
          fix_open_q.push_back(fix_q.pop_front());
        end
      end
      if (fix_open_q.size() != 0 && fix_open_q[0].cycle + 1 + FixBlockLead == cycle) begin
        check_blocks(fix_open_q.pop_front());
      end

      // A flushed request sends nothing more
      if (tpl_rd.data_flush) begin
        void'(data_q.pop_front());
        void'(accept_cycle.pop_front());
        flushes++;
      end

      // Payload beats, and no bubble inside a frame
      if (in_frame && !tpl_rd.data_valid) bubbles++;
      if (measure_gap && last_seen && !tpl_rd.data_valid) gap_cycles++;
      if (tpl_rd.data_valid && tpl_rd.data_ready) begin
        if (data_q.size() == 0) begin
          fail("payload without a request");
        end else begin
          automatic int len = data_q[0].payload.size();
          bit [7:0] keep_expected;
          if (last_seen && measure_gap && beat_idx == 0) begin
            if (gap_cycles > max_gap) max_gap = gap_cycles;
          end
          last_seen  = 0;
          gap_cycles = 0;
          if (beat_idx == 0) begin
            automatic longint accepted = accept_cycle.pop_front();
            if (accepted >= 0 && int'(cycle - accepted) > first_beat_latency)
              first_beat_latency = int'(cycle - accepted);
          end
          for (int l = 0; l < 8; l++) begin
            automatic int pos = beat_idx * 8 + l;
            keep_expected[l] = (pos < len);
            if (pos < len && tpl_rd.data[l*8+:8] != data_q[0].payload[pos])
              fail($sformatf(
                   "template %0d byte %0d: %02h, expected %02h",
                   data_q[0].tmpl,
                   pos,
                   tpl_rd.data[l*8+:8],
                   data_q[0].payload[pos]
                   ));
          end
          if (tpl_rd.keep != keep_expected)
            fail($sformatf(
                 "template %0d beat %0d keep %b, expected %b",
                 data_q[0].tmpl,
                 beat_idx,
                 tpl_rd.keep,
                 keep_expected
                 ));
          if (tpl_rd.last != ((beat_idx + 1) * 8 >= len))
            fail($sformatf("template %0d beat %0d last %b", data_q[0].tmpl, beat_idx, tpl_rd.last));
          if (tpl_rd.last) begin
            void'(data_q.pop_front());
            beat_idx  = 0;
            in_frame  = 0;
            last_seen = 1;
            fires_checked++;
          end else begin
            beat_idx++;
            in_frame = tpl_rd.data_ready;
          end
        end
      end else if (in_frame && !tpl_rd.data_ready) begin
        in_frame = 0;
      end

      // Completions and bindings
      if (done.valid && done.ready) begin
        cmd_status = int'(done.status);
        cmd_done_count++;
        bind_seen = binding.valid;
        bind_tmpl = binding.tmpl;
        bind_sid  = binding.sid;
        bind_mask = binding.ctr_mask;
        bind_len  = binding.len;
      end else if (binding.valid) begin
        fail("binding outside a completion");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    cmd.valid = 0;
    cmd.words = '0;
    cmd.nwords = '0;
    ctr.valid = 0;
    ctr.sid = '0;
    ctr.inc_mask = '0;
    install.valid = 0;
    install.sid = '0;
    install.gen = '0;
    install.active = 0;
    install.words = '0;
    req_valid = 0;
    req_tmpl = '0;
    req_sid = '0;
    req_tick = '0;
    req_ctr_ahead = '0;
    cfg.tod_offset = 0;
    cfg.ready = 1;
    cfg.enable = 1;
    cfg.kill_all = 0;
    cfg.kill_sess = '0;
    cfg.timer_tick = 16'd575;
    cfg.rto_init = '0;
    cfg.rto_min = '0;
    cfg.rto_max = '0;
    cfg.retry_limit = '0;
    cfg.delack = '0;
    cfg.keepalive_idle = '0;
    cfg.keepalive_intvl = '0;
    cfg.keepalive_probes = '0;
    cfg.persist = '0;
    cfg.fire_wait_limit = '0;
    cfg.handback_drain_limit = '0;
    cfg.ts_shift = '0;
  end

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic do_install(int sid, bit active);
    @(negedge clk);
    install.valid <= 1;
    install.sid <= sid_t'(sid);
    install.active <= active;
    @(negedge clk);
    install.valid <= 0;
    model.install(sid, active);
  endtask

  // One command, waiting for its completion
  task automatic send_cmd(logic [CmdMaxWords-1:0][AxiDataW-1:0] words, int nwords,
                          output int status);
    int done_before = cmd_done_count;
    @(negedge clk);
    cmd.valid  <= 1;
    cmd.words  <= words;
    cmd.nwords <= 4'(nwords);
    do @(posedge clk); while (!(cmd.valid && cmd.ready));
    @(negedge clk);
    cmd.valid <= 0;
    while (cmd_done_count == done_before) @(negedge clk);
    status = cmd_status;
  endtask

  function automatic logic [31:0] patch_word(tb_patch_t p);
    patch_desc_t desc;
    desc = '0;
    desc.offset = 8'(p.offset);
    desc.width = 5'(p.width);
    desc.kind = patch_kind_e'(p.kind);
    desc.arg = 8'(p.arg);
    return 32'(desc);
  endfunction

  int tag_next = 1;

  // TMPL_LOAD through the host buffer, checked against the model
  task automatic tmpl_load(int tmpl, int sid, byte unsigned bytes[$], tb_patch_t list[$],
                           int hbuf_offset, int npatch = -1, int nwords = -1, string what = "");
    logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
    cmd_tmpl_load_t head;
    int status;
    int expected;
    bit busy;
    if (npatch < 0) npatch = list.size();
    if (nwords < 0) nwords = 1 + (npatch + 3) / 4;
    foreach (bytes[k]) hbuf_mem[(hbuf_offset+k)%CfgHostBufBytes] = bytes[k];
    head = '0;
    head.opcode = OP_TMPL_LOAD;
    head.words = 8'(nwords);
    head.tag = tag_t'(tag_next++);
    head.tmpl = tmpl_t'(tmpl);
    head.sid = sid_t'(sid);
    head.len = TmplLenW'(bytes.size());
    head.npatch = 4'(npatch);
    head.hbuf_offset = HbufAddrW'(hbuf_offset);
    words = '0;
    words[0] = AxiDataW'(head);
    foreach (list[j]) if (j < 8) words[1+j/4][32*(j%4)+:32] = patch_word(list[j]);
    busy = (tmpl < CfgTemplates) && tmpl_busy[tmpl%CfgTemplates];
    expected =
        model.expect_status(tmpl, sid, bytes.size(), hbuf_offset, npatch, nwords, list, busy);
    send_cmd(words, nwords, status);
    if (status != expected) begin
      fail($sformatf(
           "TMPL_LOAD %s template %0d: status %02h, expected %02h", what, tmpl, status, expected));
    end
    if ($test$plusargs("verbose")) begin
      $display("tb_tmpl: load %0d session %0d len %0d status %02h", tmpl, sid, bytes.size(),
               status);
      foreach (list[j])
      $display(
          "tb_tmpl:   field offset %0d width %0d kind %0d arg %0d",
          list[j].offset,
          list[j].width,
          list[j].kind,
          list[j].arg
      );
    end
    if (status == 0 && expected == 0) begin
      model.load(tmpl, sid, bytes, list);
      if (!bind_seen || bind_tmpl != tmpl_t'(tmpl) || bind_sid != sid_t'(sid) ||
          bind_mask != model.ctr_mask(
              tmpl
          ) || bind_len != TmplLenW'(bytes.size()))
        fail($sformatf("binding of template %0d wrong or missing", tmpl));
    end else if (bind_seen) begin
      fail($sformatf("binding announced for a refused load of template %0d", tmpl));
    end
  endtask

  task automatic ctr_set(int sid, int index, bit [63:0] value, int expected = 0);
    logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
    cmd_ctr_set_t set_cmd;
    int status;
    set_cmd = '0;
    set_cmd.opcode = OP_CTR_SET;
    set_cmd.words = 8'd1;
    set_cmd.tag = tag_t'(tag_next++);
    set_cmd.sid = sid_t'(sid);
    set_cmd.ctr = 8'(index);
    set_cmd.value = value;
    words = '0;
    words[0] = AxiDataW'(set_cmd);
    send_cmd(words, 1, status);
    if (status != expected)
      fail($sformatf(
           "CTR_SET session %0d counter %0d: status %02h, expected %02h",
           sid,
           index,
           status,
           expected
           ));
  endtask

  // Fire requests, presented back to back from a queue
  typedef struct {
    int tmpl;
    tb_tick_t tick;
    int ahead[2];
  } fire_req_t;

  fire_req_t fire_q[$];

  bit req_taken;
  always @(posedge clk) req_taken <= req_valid && req_ready;

  // Request fields the payload does not depend on
  always @(negedge clk) begin
    if (!req_valid || req_taken) begin
      req_tls <= step_probe ? 1'b0 : 1'($urandom());
      req_rec <= rec_t'({$urandom(), $urandom()});
      req_alt <= 1'($urandom());
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (!req_valid || req_taken) begin
        if (fire_q.size() != 0 && !rst) begin
          automatic fire_req_t req = fire_q.pop_front();
          req_valid <= 1;
          req_tmpl <= tmpl_t'(req.tmpl);
          req_sid <= sid_t'(model.tmpl_sid[req.tmpl]);
          req_tick.instr <= req.tick.instr;
          req_tick.side <= side_e'(req.tick.side);
          req_tick.price <= req.tick.price;
          req_tick.qty <= req.tick.qty;
          req_tick.feed_seq <= req.tick.feed_seq;
          req_tick.feed_time <= req.tick.feed_time;
          req_ctr_ahead[0] <= 2'(req.ahead[0]);
          req_ctr_ahead[1] <= 2'(req.ahead[1]);
        end else begin
          req_valid <= 0;
        end
      end
    end
  end

  function automatic tb_tick_t random_tick();
    tb_tick_t tick;
    tick.instr = $urandom();
    tick.side = 1'($urandom());
    tick.price = {$urandom(), $urandom()};
    tick.qty = {$urandom(), $urandom()};
    tick.feed_seq = $urandom();
    tick.feed_time = $urandom();
    return tick;
  endfunction

  task automatic fire(int tmpl);
    fire_req_t req;
    req.tmpl = tmpl;
    req.tick = random_tick();
    req.ahead[0] = $urandom_range(0, 2);
    req.ahead[1] = $urandom_range(0, 2);
    fire_q.push_back(req);
  endtask

  task automatic drain_fires();
    int waited = 0;
    while ((fire_q.size() != 0 || req_valid || data_q.size() != 0 || info_q.size() != 0) &&
           waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20000) fail("fires did not drain");
  endtask

  // Random commits on the installed sessions
  bit commits_on = 0;
  initial begin
    forever begin
      @(negedge clk);
      ctr.valid <= 0;
      if (commits_on && $urandom_range(0, 7) == 0) begin
        ctr.valid <= 1;
        ctr.sid <= sid_t'($urandom_range(0, Installed - 1));
        ctr.inc_mask <= 2'($urandom_range(1, 3));
        @(negedge clk);
        ctr.valid <= 0;
        cycles($urandom_range(2, 6));
      end
    end
  end

  // Random valid patch list for a body of len bytes
  function automatic void random_patches(int len, ref tb_patch_t list[$]);
    int want = $urandom_range(0, 8);
    list = {};
    for (int attempt = 0; attempt < 60 && list.size() < want; attempt++) begin
      tb_patch_t p;
      tb_patch_t trial[$];
      int status;
      p.kind = $urandom_range(0, 4);
      case (p.kind)
        0: p.width = $urandom_range(1, 8);
        1: p.width = $urandom_range(1, 20);
        2: p.width = 6;
        3: p.width = 3;
        default: p.width = $urandom_range(1, 8);
      endcase
      if (p.width > len) continue;
      p.offset = $urandom_range(0, len - p.width);
      case (p.kind)
        0, 1: p.arg = $urandom_range(0, 1);
        3:
        p.arg = (p.offset == 0) ?
            0 : (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, p.offset - 1));
        4: p.arg = $urandom_range(0, 5);
        default: p.arg = 0;
      endcase
      trial = list;
      trial.push_back(p);
      status =
          model.expect_status(0, 0, len, 0, trial.size(), 1 + (trial.size() + 3) / 4, trial, 0);
      if (status == 'h00 || status == 'h04) list = trial;
    end
  endfunction

  function automatic void random_body(int len, ref byte unsigned bytes[$]);
    bytes = {};
    for (int k = 0; k < len; k++) bytes.push_back(8'($urandom()));
  endfunction

  function automatic tb_patch_t make_patch(int offset, int width, int kind, int arg);
    tb_patch_t p;
    p.offset = offset;
    p.width = width;
    p.kind = kind;
    p.arg = arg;
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    byte unsigned bytes[$];
    tb_patch_t list[$];
    tb_patch_t none[$];
    int loaded_tmpls[$];
    int ptmpl;
    int status;
    bit [63:0] special[$];
    longint reset_cycle;
    int second_cases[$] = '{45296, 45299, 46799, 35999, 71999, 3599};

    ptp_sec = 48'd1_700_000_000;
    ptp_ns  = $urandom_range(0, 999_999_999);
    ptp_ps  = 0;
    cycles(5);
    rst <= 0;
    $display("tb_tmpl: reset released");
    do @(negedge clk); while (!init_done);
    $display("tb_tmpl: init_done after %0d cycles", cycle);

    for (int s = 0; s < Installed; s++) do_install(s, 1);

    // Random bodies with every patch kind
    $display("tb_tmpl: loading random templates");
    for (int t = 0; t < 24; t++) begin
      automatic
      int
      len = ($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          1, 24
      ) : $urandom_range(
          1, 256
      );
      random_body(len, bytes);
      random_patches(len, list);
      tmpl_load(t, $urandom_range(0, Installed - 1), bytes, list, 16 * $urandom_range(
                0, (CfgHostBufBytes - 256) / 16), -1, -1, "random");
      loaded_tmpls.push_back(t);
    end

    // One template with a field of each kind and a FIX checksum
    random_body(200, bytes);
    list = {
      make_patch(4, 12, 1, 0),
      make_patch(16, 4, 0, 1),
      make_patch(20, 6, 2, 0),
      make_patch(26, 4, 4, 0),
      make_patch(30, 1, 4, 1),
      make_patch(32, 2, 4, 2),
      make_patch(193, 3, 3, 0)
    };
    tmpl_load(30, 1, bytes, list, 4096, -1, -1, "all kinds");
    loaded_tmpls.push_back(30);

    // Counter values that carry through many decimal digits
    $display("tb_tmpl: CTR_SET");
    special = {
      64'd0,
      64'd9,
      64'd99,
      64'd999_999_999_999,
      64'hffff_ffff_ffff_fffe,
      64'd9_999_999_999_999_999_998,
      64'hffff_ffff_ffff_ffff
    };
    for (int s = 0; s < Installed; s++) begin
      ctr_set(s, 0, special[s%special.size()]);
      ctr_set(s, 1, {$urandom(), $urandom()});
    end

    $display("tb_tmpl: firing with backpressure, commits and precompute row reads");
    data_ready_pct = 60;
    commits_on = 1;
    row_tmpls = loaded_tmpls;
    rows_on = 1;
    for (int f = 0; f < 300; f++) begin
      fire(loaded_tmpls[$urandom_range(0, loaded_tmpls.size()-1)]);
      if ($urandom_range(0, 3) == 0) cycles($urandom_range(1, 40));
      while (fire_q.size() > 4) @(negedge clk);
    end
    drain_fires();
    commits_on = 0;
    rows_on = 0;
    cycles(20);
    $display("tb_tmpl: %0d fires checked", fires_checked);
    $display("tb_tmpl: %0d precompute rows checked, longest wait for a grant %0d cycles",
             rows_checked, row_wait_max);
    if (rows_checked == 0) fail("no precompute row was read");

    // Wrapping counters
    ctr_set(2, 0, 64'hffff_ffff_ffff_ffff);
    ctr_set(2, 1, 64'd9_999_999_999_999_999_999);
    random_body(64, bytes);
    list = {make_patch(0, 20, 1, 1), make_patch(20, 8, 0, 0), make_patch(30, 2, 1, 0)};
    tmpl_load(31, 2, bytes, list, 0, -1, -1, "wrap");
    for (int f = 0; f < 12; f++) fire(31);
    drain_fires();

    // Errors change nothing
    $display("tb_tmpl: limits and errors");
    random_body(100, bytes);
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 0, 0)}, 8, -1, -1, "unaligned");
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 0, 0)}, CfgHostBufBytes - 64, -1, -1, "past buffer");
    tmpl_load(30, 1, bytes, {make_patch(98, 4, 0, 0)}, 0, -1, -1, "past len");
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 0, 0), make_patch(12, 4, 4, 0)}, 0, -1, -1,
              "overlap");
    tmpl_load(30, 1, bytes, {make_patch(10, 9, 0, 0)}, 0, -1, -1, "bin width");
    tmpl_load(30, 1, bytes, {make_patch(10, 21, 1, 0)}, 0, -1, -1, "ascii width");
    tmpl_load(30, 1, bytes, {make_patch(10, 5, 2, 0)}, 0, -1, -1, "bcd width");
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 3, 0)}, 0, -1, -1, "sum8 width");
    tmpl_load(30, 1, bytes, {make_patch(10, 0, 4, 0)}, 0, -1, -1, "tick width");
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 0, 2)}, 0, -1, -1, "counter index");
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 4, 6)}, 0, -1, -1, "tick field");
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 5, 0)}, 0, -1, -1, "unknown kind");
    tmpl_load(30, 1, bytes, {make_patch(10, 3, 3, 10)}, 0, -1, -1, "empty sum8");
    tmpl_load(30, 1, bytes, {make_patch(10, 3, 3, 20)}, 0, -1, -1, "sum8 after field");
    tmpl_load(29, 1, bytes, {make_patch(50, 3, 3, 5), make_patch(3, 4, 0, 0)}, 0, -1, -1,
              "sum8 range starts inside a field");
    tmpl_load(30, 1, bytes, {
              make_patch(50, 3, 3, 5), make_patch(60, 3, 3, 6), make_patch(3, 4, 0, 0)}, 0, -1, -1,
              "two ranges start in a field");
    tmpl_load(30, 1, bytes, {make_patch(50, 3, 3, 0), make_patch(20, 3, 3, 0)}, 0, -1, -1,
              "sum8 in sum8");
    random_body(0, bytes);
    tmpl_load(30, 1, bytes, none, 0, -1, -1, "len 0");
    random_body(257, bytes);
    tmpl_load(30, 1, bytes, none, 0, -1, -1, "len 257");
    random_body(100, bytes);
    tmpl_load(30, 1, bytes, {make_patch(10, 4, 0, 0)}, 0, -1, 3, "words");
    tmpl_load(30, 1, bytes, {make_patch(0, 20, 1, 0), make_patch(30, 20, 1, 1)}, 0, -1, -1,
              "33 bytes");
    tmpl_load(30, 1, bytes, {
              make_patch(0, 1, 0, 0),
              make_patch(16, 1, 0, 0),
              make_patch(32, 1, 0, 0),
              make_patch(48, 1, 0, 0),
              make_patch(64, 1, 0, 0)
              }, 0, -1, -1, "5 blocks");
    tmpl_load(30, 1, bytes, {
              make_patch(0, 1, 0, 0),
              make_patch(1, 1, 0, 0),
              make_patch(2, 1, 0, 0),
              make_patch(3, 1, 0, 0),
              make_patch(4, 1, 0, 0),
              make_patch(5, 1, 0, 0),
              make_patch(6, 1, 0, 0),
              make_patch(7, 1, 0, 0)
              }, 0, 9, 4, "9 fields");
    tmpl_load(30, Installed, bytes, none, 0, -1, -1, "no session");
    tmpl_busy[30] = 1;
    tmpl_load(30, 1, bytes, none, 0, -1, -1, "busy");
    tmpl_busy[30] = 0;
    for (int f = 0; f < 6; f++) fire(30);
    for (int f = 0; f < 6; f++) fire(29);
    drain_fires();
    loaded_tmpls.push_back(29);

    // CTR_SET and opcode errors
    ctr_set(0, 2, 64'd5, 'h03);
    begin
      logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
      cmd_arm_w0_t arm;
      arm = '0;
      arm.opcode = OP_ARM;
      arm.words = 8'd2;
      words = '0;
      words[0] = AxiDataW'(arm);
      send_cmd(words, 2, status);
      if (status != 'h01) fail($sformatf("ARM to the template unit: status %02h", status));
    end

    // Install zeroes both counters
    $display("tb_tmpl: install zeroes counters");
    do_install(1, 0);
    do_install(1, 1);
    cycles(4);
    for (int f = 0; f < 4; f++) fire(30);
    drain_fires();

    // Time of day across a day boundary
    $display("tb_tmpl: time of day over midnight");
    @(negedge clk);
    cfg.tod_offset <= -32'sd7200;
    ptp_sec = 48'd1_700_000_000 + 48'd86400 - 48'(((1_700_000_000 - 7200) % 86400)) - 48'd1;
    ptp_ns  = 999_995_000;
    cycles(100);
    for (int f = 0; f < 40; f++) begin
      fire(30);
      cycles(150);
    end
    drain_fires();
    if (tod_last_second == 0 || tod_first_second == 0)
      fail($sformatf(
           "midnight not covered: %0d fires at 23:59:59, %0d at 00:00:00",
           tod_last_second,
           tod_first_second
           ));

    // Second boundaries that carry into minutes, tens of minutes and hours
    foreach (second_cases[k]) begin
      longint base = 64'd1_700_000_000;
      longint shift = ((second_cases[k] - (base - 7200)) % 86400 + 86400) % 86400;
      $display("tb_tmpl: time of day over second %0d of the day", second_cases[k]);
      @(negedge clk);
      ptp_sec = 48'(base + shift);
      ptp_ns = 999_999_000;
      watch_hms = 24'(tmpl_model::tod_bcd(48'(base + shift + 1), 0, -7200) >> 24);
      watch_hits = 0;
      cycles(80);
      for (int f = 0; f < 12; f++) begin
        fire(30);
        cycles(100);
      end
      drain_fires();
      if (watch_hits == 0) fail($sformatf("no fire after second %0d", second_cases[k]));
    end

    // A PTP step while firing
    $display("tb_tmpl: PTP jump");
    for (int f = 0; f < 10; f++) fire(30);
    cycles(3);
    ptp_sec = ptp_sec + 48'd12345;
    ptp_ns  = 500_000_000;
    for (int f = 0; f < 10; f++) fire(30);
    drain_fires();

    // Step the PTP time back within the second, after the tracker has moved a few microseconds
    $display("tb_tmpl: PTP step back by 5 us");
    cycles(2000);
    @(negedge clk);
    ptp_ns = ptp_ns - 32'd5000;
    for (int f = 0; f < 10; f++) fire(30);
    drain_fires();

    // One plain request in each cycle around a microsecond step of the PTP
    // time. The converter steps a few cycles after the PTP time does, and a
    // request in any of these cycles must be taken at once with the time of
    // its sample.
    $display("tb_tmpl: requests around microsecond steps");
    cycles(2000);
    step_probe = 1;
    probe_waits = 0;
    probe_offsets = '0;
    for (int offset = 0; offset < 13; offset++) begin
      longint seen;
      seen = us_step_cycle;
      while (us_step_cycle == seen) @(negedge clk);
      while (cycle - us_step_cycle < offset) @(negedge clk);
      fire(30);
      drain_fires();
    end
    step_probe = 0;
    if (probe_waits != 0)
      fail($sformatf("%0d request cycles refused near microsecond steps", probe_waits));
    if (probe_offsets[12:2] != '1)
      fail($sformatf("requests did not reach every cycle after a step: %b", probe_offsets));
    $display("tb_tmpl: requests taken at cycles %b after a microsecond step, %0d refused",
             probe_offsets, probe_waits);
    $display("FIGURE tmpl_tod_step_refusals %0d count limit 0", probe_waits);

    // CTR_SET while frames of the same sessions commit
    $display("tb_tmpl: CTR_SET among commits");
    commits_on = 1;
    for (int k = 0; k < 16; k++)
    ctr_set(k % Installed, $urandom_range(0, 1), {$urandom(), $urandom()});
    commits_on = 0;
    cycles(20);
    foreach (loaded_tmpls[k]) fire(loaded_tmpls[k]);
    drain_fires();

    // Flushed payloads: the next fire follows with its own bytes
    $display("tb_tmpl: flushed payloads");
    data_ready_pct = 80;
    flush_pct = 25;
    for (int f = 0; f < 40; f++) fire(loaded_tmpls[$urandom_range(0, loaded_tmpls.size()-1)]);
    drain_fires();
    flush_pct = 0;
    cycles(4);
    if (flushes == 0) fail("no payload was flushed");
    $display("tb_tmpl: %0d payloads flushed", flushes);

    // Back-to-back fires with the payload always accepted, while precompute rows
    // are read in the free cycles
    $display("tb_tmpl: back-to-back fires");
    data_ready_pct = 100;
    row_tmpls = loaded_tmpls;
    rows_on = 1;
    cycles(4);
    measure_gap = 1;
    last_seen = 0;
    bubbles = 0;
    for (int f = 0; f < 60; f++) fire(loaded_tmpls[$urandom_range(0, loaded_tmpls.size()-1)]);
    drain_fires();
    measure_gap = 0;
    rows_on = 0;
    cycles(8);
    if (bubbles != 0) fail($sformatf("%0d bubbles inside frames", bubbles));
    $display("tb_tmpl: longest payload gap between back-to-back fires %0d cycles", max_gap);
    $display("tb_tmpl: first payload beat %0d cycles after an idle request", first_beat_latency);

    // Reset in mid-traffic, then a command in the first cycle after it
    $display("tb_tmpl: reset in mid-traffic");
    data_ready_pct = 50;
    for (int f = 0; f < 6; f++) fire(loaded_tmpls[f]);
    cycles(12);
    begin
      logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
      cmd_ctr_set_t set_cmd;
      set_cmd = '0;
      set_cmd.opcode = OP_CTR_SET;
      set_cmd.words = 8'd1;
      set_cmd.sid = sid_t'(3);
      set_cmd.value = 64'd77;
      words = '0;
      words[0] = AxiDataW'(set_cmd);
      @(negedge clk);
      rst <= 1;
      fire_q.delete();
      req_valid <= 0;
      cycles(3);
      info_q.delete();
      data_q.delete();
      fix_q.delete();
      fix_open_q.delete();
      accept_cycle.delete();
      beat_idx = 0;
      in_frame = 0;
      last_seen = 0;
      model = new(CfgSessions, CfgTemplates, CfgHostBufBytes);
      loaded_tmpls.delete();
      @(negedge clk);
      rst <= 0;
      reset_cycle = cycle;
      cmd.valid  <= 1;
      cmd.words  <= words;
      cmd.nwords <= 4'd1;
      do @(posedge clk); while (!(cmd.valid && cmd.ready));
      if (!init_done) fail("command accepted before init_done");
      @(negedge clk);
      cmd.valid <= 0;
      do @(posedge clk); while (!(done.valid && done.ready));
      if (done.status != ST_OK) fail($sformatf("CTR_SET after reset: status %02h", done.status));
      $display("tb_tmpl: command done %0d cycles after reset", cycle - reset_cycle);
    end
    for (int s = 0; s < Installed; s++) do_install(s, 1);
    ctr_set(3, 1, 64'd123_456_789);
    for (int t = 0; t < 4; t++) begin
      automatic int len = $urandom_range(1, 256);
      random_body(len, bytes);
      random_patches(len, list);
      tmpl_load(t, 3, bytes, list, 256 * t, -1, -1, "after reset");
      loaded_tmpls.push_back(t);
    end
    random_body(40, bytes);
    tmpl_load(4, 3, bytes, {make_patch(0, 20, 1, 1), make_patch(20, 8, 0, 0)}, 2048, -1, -1,
              "counters after reset");
    for (int f = 0; f < 20; f++) fire($urandom_range(0, 4));
    drain_fires();

    cycles(20);
    $display("tb_tmpl: %0d fires checked, %0d with patched blocks, %0d errors", fires_checked,
             blocks_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
