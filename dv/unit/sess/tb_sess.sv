// Session unit directed testbench

module tb_sess;
  import mz_pkg::*;

  logic clk;
  logic rst;
  logic init_done;
  ptp_t ptp_time;
  int   cycle;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_cmd_if cmd ();
  mz_done_if done ();
  mz_evt_if evt ();
  mz_hit_if hit ();
  mz_install_if install ();
  mz_gen_if gen ();
  mz_fire_rpt_if fire_rpt ();
  mz_job_if job ();
  mz_frame_done_if frame_done ();
  mz_ctr_if ctr ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_tmr_req_if tmr_req ();
  mz_resend_if resend ();
  mz_ring_stat_if ring_stat ();
  mz_aes_key_if aes_key ();
  mz_rec_if rec ();
  mz_gh_rdy_if gh_rdy ();

  // Only plain sessions are installed here, so no key is ever requested and
  // every precompute slot reads as ready
  assign aes_key.ready = 1'b1;
  assign aes_key.done = 1'b0;
  assign aes_key.done_sid = '0;
  assign aes_key.h = '0;
  assign rec.read_done = 1'b0;
  assign rec.read_done_sid = '0;
  assign gh_rdy.ready = 1'b1;
  assign gh_rdy.ready_all = '1;

  mz_sess dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_time),
      .cmd(cmd),
      .done(done),
      .evt(evt),
      .hit(hit),
      .install(install),
      .gen(gen),
      .fire_rpt(fire_rpt),
      .job(job),
      .frame_done(frame_done),
      .ctr(ctr),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .tmr_req(tmr_req),
      .resend(resend),
      .ring_stat(ring_stat),
      .key(aes_key),
      .rec(rec),
      .gh_rdy(gh_rdy)
  );

  // Fixed inputs
  assign cfg.timer_tick = 16'd575;
  assign cfg.fire_wait_limit = 16'd2000;
  assign cfg.handback_drain_limit = 32'd100000;
  assign cfg.ts_shift = 32'd10;
  assign gen.install_block = '0;
  assign ring_stat.desc_avail = '1;
  assign ring_stat.edge_valid = 1'b0;
  assign ring_stat.edge_sid = '0;
  assign ring_stat.edge_seq = '0;
  assign done.ready = 1'b1;
  assign evt.ready = 1'b1;
  assign tmr_req.valid = 1'b0;
  assign tmr_req.sid = '0;
  assign tmr_req.kind = TMR_ACK_NOW;
  assign tmr_req.reason = HB_HOST;
  assign tmr_req.cwnd_valid = 1'b0;
  assign tmr_req.cwnd_sid = '0;
  assign tmr_req.cwnd = '0;
  assign resend.rdy_valid = 1'b0;
  assign resend.rdy_sid = '0;
  assign resend.rdy_seq = '0;
  assign resend.rdy_len = '0;
  assign resend.rdy_sum = '0;
  assign resend.rdy_slot = '0;
  assign ackupd.valid = 1'b0;
  assign ackupd.sid = '0;
  assign ackupd.una_valid = 1'b0;
  assign ackupd.snd_una = '0;
  assign ackupd.peer_wnd = '0;
  assign ackupd.rcv_nxt = '0;
  assign ackupd.ts_recent = '0;
  assign ackupd.dup_ack = 1'b0;
  assign ackupd.rtt_valid = 1'b0;
  assign ackupd.rtt_sample = '0;
  assign ackupd.data_in_order = 1'b0;
  assign ackupd.out_of_order = 1'b0;
  assign ackupd.rst = 1'b0;
  assign ackupd.fin = 1'b0;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ptp_time <= {48'd5, 32'(cycle * 2)};
  end

  // Watchdog
  initial begin
    #100000;
    $display("ERROR: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR: %s", text);
  endtask

  // Completions and events seen
  typedef struct packed {
    tag_t tag;
    opcode_e opcode;
    status_e status;
    logic [63:0] detail;
  } done_t_q;
  done_t_q dones[$];
  typedef struct {
    logic [1:0][127:0] beats;
    logic two;
  } evt_rec_t;
  evt_rec_t events[$];

  always @(posedge clk) begin
    if (done.valid && done.ready) begin
      dones.push_back('{tag: done.tag, opcode: done.opcode, status: done.status,
                      detail: done.detail});
    end
    if (evt.valid && evt.ready) begin
      events.push_back('{beats: evt.beats, two: evt.two_beats});
    end
  end

  // Frame builder model: one frame at a time
  typedef struct {
    logic [3:0] id;
    job_kind_e kind;
    spec_e spec;
    logic [31:0] seq;
    logic [15:0] ip_id;
    logic [15:0] pay_len;
    logic alt_valid;
    logic [3:0] alt_lead;
    logic [31:0] alt_seq;
  } job_rec_t;
  job_rec_t jobs[$];
  job_rec_t seen_jobs[$];
  logic [15:0] go_seen;
  logic [15:0] go_ok_seen;
  logic [15:0] aborted_ids;
  int job_cycle[$];

  logic busy;
  int hit_seen_cycle;

  // The hit is registered on entry and the job builder samples the session a cycle
  // before it builds the job
  localparam int HitToJobLimit = 4;

  assign job.ready = !busy;
  // The frame builder model copies no payload, so its ring write FIFO never fills
  assign job.copy_room = 16'hffff;

  always @(posedge clk) begin
    if (hit.valid && hit.ready) begin
      hit_seen_cycle <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      go_seen <= '0;
      go_ok_seen <= '0;
    end else begin
      if (job.valid && job.ready) begin
        job_rec_t r;
        r = '{
            id: job.id,
            kind: job.kind,
            spec: job.spec,
            seq: job.seq,
            ip_id: job.ip_id,
            pay_len: job.pay_len,
            alt_valid: job.alt_valid,
            alt_lead: job.alt_lead_id,
            alt_seq: job.alt_seq
        };
        jobs.push_back(r);
        seen_jobs.push_back(r);
        job_cycle.push_back(cycle);
        $display("[%0d] job id=%0d kind=%0d seq=%08x ip_id=%04x len=%0d alt=%0d alt_seq=%08x",
                 cycle, job.id, job.kind, job.seq, job.ip_id, job.pay_len, job.alt_valid,
                 job.alt_seq);
      end
      if (job.go_valid) begin
        go_seen[job.go_id] <= 1'b1;
        go_ok_seen[job.go_id] <= job.go_ok;
        $display("[%0d] verdict id=%0d ok=%0d reason=%0d", cycle, job.go_id, job.go_ok,
                 job.go_reason);
      end
    end
  end

  initial begin
    frame_done.pass_valid = 1'b0;
    frame_done.valid = 1'b0;
    aborted_ids = '0;
    busy = 1'b0;
    forever begin
      job_rec_t r;
      logic [31:0] seq;
      logic commit;
      @(posedge clk);
      if (jobs.size() == 0) continue;
      busy <= 1'b1;
      r   = jobs[0];
      seq = (r.alt_valid && aborted_ids[r.alt_lead]) ? r.alt_seq : r.seq;
      repeat (7) @(posedge clk);
      commit = 1'b1;
      if (r.kind == JOB_FIRE && r.spec == SPEC_HEADER) begin
        if (!go_seen[r.id]) fail("verdict missing at the checksum beat");
        commit = go_ok_seen[r.id];
      end
      go_seen[r.id] = 1'b0;
      if (commit) begin
        frame_done.pass_valid <= 1'b1;
        frame_done.pass_id <= r.id;
        @(posedge clk);
        frame_done.pass_valid <= 1'b0;
        repeat (int'(r.pay_len) / 8) @(posedge clk);
      end
      aborted_ids[r.id] = !commit;
      frame_done.valid <= 1'b1;
      frame_done.id <= r.id;
      frame_done.kind <= r.kind;
      frame_done.sid <= '0;
      frame_done.committed <= commit;
      frame_done.seq <= seq;
      frame_done.pay_len <= r.pay_len;
      frame_done.pay_sum <= '0;
      frame_done.ctr_mask <= '0;
      frame_done.time_first_beat <= ptp_time;
      frame_done.tod_bcd <= '0;
      @(posedge clk);
      frame_done.valid <= 1'b0;
      void'(jobs.pop_front());
      busy <= 1'b0;
    end
  end

  // Command driver
  task automatic send_cmd(logic [CmdMaxWords-1:0][127:0] words, int nwords);
    cmd.valid  <= 1'b1;
    cmd.words  <= words;
    cmd.nwords <= 4'(nwords);
    @(posedge clk);
    while (!cmd.ready) @(posedge clk);
    cmd.valid <= 1'b0;
  endtask

  task automatic wait_done(tag_t tag, status_e status, logic [63:0] detail, bit check_detail);
    int waited = 0;
    while (1) begin
      foreach (dones[i]) begin
        if (dones[i].tag == tag) begin
          if (dones[i].status != status)
            fail($sformatf("tag %0d status %0d, expected %0d", tag, dones[i].status, status));
          if (check_detail && dones[i].detail != detail)
            fail($sformatf("tag %0d detail %0d, expected %0d", tag, dones[i].detail, detail));
          dones.delete(i);
          $display("[%0d] done tag=%0d status=%0d", cycle, tag, status);
          return;
        end
      end
      @(posedge clk);
      if (++waited > 2000) begin
        fail($sformatf("no completion for tag %0d", tag));
        return;
      end
    end
  endtask

  task automatic fire(trg_t trg, logic [TmplLenW-1:0] len, spec_e spec, gen_t g);
    hit.valid <= 1'b1;
    hit.trg <= trg;
    hit.tmpl <= tmpl_t'(trg);
    hit.sid <= '0;
    hit.gen <= g;
    hit.spec <= spec;
    hit.ctr_mask <= '0;
    hit.tmpl_len <= len;
    hit.tick <= '0;
    hit.tick_first <= 1'b1;
    hit.tick_last <= 1'b1;
    hit.refuse <= 1'b0;
    hit.reason <= RSN_PEER_WINDOW;
    @(posedge clk);
    while (!hit.ready) @(posedge clk);
    hit.valid <= 1'b0;
  endtask

  task automatic expect_fired(trg_t trg, logic [31:0] seq, int len);
    foreach (events[i]) begin
      evt_fired_b0_t b0;
      evt_fired_b1_t b1;
      b0 = events[i].beats[0];
      b1 = events[i].beats[1];
      if (b0.etype == EVT_FIRED && b0.trg == trg) begin
        if (b1.seq != seq || b1.len != 16'(len))
          fail($sformatf(
               "FIRED %0d seq %08x len %0d, expected %08x %0d", trg, b1.seq, b1.len, seq, len));
        else $display("FIRED trigger %0d seq %08x len %0d as expected", trg, seq, len);
        events.delete(i);
        return;
      end
    end
    fail($sformatf("no FIRED for trigger %0d", trg));
  endtask

  task automatic expect_refused(trg_t trg, refuse_reason_e reason);
    foreach (events[i]) begin
      evt_refused_t r;
      r = events[i].beats[0];
      if (r.etype == EVT_REFUSED && r.trg == trg) begin
        if (r.reason != reason)
          fail($sformatf("REFUSED %0d reason %0d, expected %0d", trg, r.reason, reason));
        else $display("REFUSED trigger %0d reason %0d as expected", trg, reason);
        events.delete(i);
        return;
      end
    end
    fail($sformatf("no REFUSED for trigger %0d", trg));
  endtask

  initial begin
    logic [CmdMaxWords-1:0][127:0] words;
    cmd_install_w0_t w0;
    cmd_install_w1_t w1;
    cmd_install_w2_t w2;
    cmd_install_w3_t w3;
    cmd_install_w7_t w7;
    cmd_send_t send;
    cmd_handback_t hb;
    int hit_cycle;
    evt_handback_b0_t hb0;
    bit found;

    rst = 1'b1;
    cmd.valid = 1'b0;
    hit.valid = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Install session 0: window 300 bytes from snd_nxt 0x1000
    $display("step: install");
    w0 = '0;
    w0.opcode = OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.tag = 16'd1;
    w0.sid = '0;
    w0.mode = MODE_TCP;
    w0.ts_en = 1'b1;
    w0.mss = 16'd1000;
    w1 = '0;
    w1.dst_mac = 48'h0a0b0c0d0e0f;
    w1.src_mac = 48'h0200_0000_0001;
    w2 = '0;
    w2.snd_nxt = 32'h1000;
    w2.src_ip = 32'h0a010007;
    w2.dst_ip = 32'h0a090402;
    w3 = '0;
    w3.rcv_nxt = 32'h2000;
    w3.peer_wnd = 16'd300;
    w3.rcv_wnd = 16'd4096;
    w7 = '0;
    w7.ring_log2 = 8'd16;
    w7.ip_id = 16'h0100;
    words = '0;
    words[0] = w0;
    words[1] = w1;
    words[2] = w2;
    words[3] = w3;
    words[7] = w7;
    send_cmd(words, 8);
    wait_done(16'd1, ST_OK, 64'd1, 1'b1);

    // Fire with spec=header and measure hit to job
    $display("step: single fire");
    hit_cycle = cycle;
    fire(12'd1, 9'd100, SPEC_HEADER, 4'd1);
    repeat (40) @(posedge clk);
    if (seen_jobs.size() != 1) fail("first fire gave no job");
    else begin
      if (seen_jobs[0].seq != 32'h1000 || seen_jobs[0].ip_id != 16'h0100 || seen_jobs[0].pay_len != 16'd100)
        fail("first fire job fields");
      $display("FIGURE sess_hit_to_job_cycles %0d cycles limit %0d", job_cycle[0] - hit_seen_cycle,
               HitToJobLimit);
      if (job_cycle[0] - hit_seen_cycle > HitToJobLimit)
        fail($sformatf("hit to job over %0d cycles", HitToJobLimit));
    end
    expect_fired(12'd1, 32'h1000, 100);

    // Two hits on one tick: the first overruns the window and aborts
    $display("step: second fire with the first aborting");
    fire(12'd2, 9'd250, SPEC_HEADER, 4'd1);
    fire(12'd3, 9'd100, SPEC_HEADER, 4'd1);
    repeat (300) @(posedge clk);
    if (seen_jobs.size() != 3) fail("second tick jobs missing");
    else begin
      if (seen_jobs[1].seq != 32'h1064) fail("leader seq");
      if (!seen_jobs[2].alt_valid || seen_jobs[2].alt_seq != 32'h1064 || seen_jobs[2].seq != 32'h115e)
        fail("follower variants");
      if (seen_jobs[2].ip_id != 16'h0102) fail("follower primary IP ID");
    end
    expect_refused(12'd2, RSN_PEER_WINDOW);
    expect_fired(12'd3, 32'h1064, 100);

    // A stale generation is refused at once
    $display("step: stale generation");
    fire(12'd4, 9'd10, SPEC_HEADER, 4'd2);
    repeat (10) @(posedge clk);
    expect_refused(12'd4, RSN_SESSION);

    // Host send of one segment
    $display("step: host send");
    send = '0;
    send.opcode = OP_HOST_SEND;
    send.words = 8'd1;
    send.tag = 16'd2;
    send.sid = '0;
    send.hbuf_offset = 16'h0040;
    send.len = 16'd50;
    words = '0;
    words[0] = send;
    send_cmd(words, 1);
    wait_done(16'd2, ST_OK, 64'd50, 1'b1);
    if (seen_jobs.size() != 4 || seen_jobs[3].seq != 32'h10c8 || seen_jobs[3].pay_len != 16'd50)
      fail("host segment job");

    // Handback reports the committed state
    $display("step: handback");
    hb = '0;
    hb.opcode = OP_SESS_HANDBACK;
    hb.words = 8'd1;
    hb.tag = 16'd3;
    hb.sid = '0;
    words = '0;
    words[0] = hb;
    send_cmd(words, 1);
    wait_done(16'd3, ST_OK, '0, 1'b0);
    found = 1'b0;
    foreach (events[i]) begin
      hb0 = events[i].beats[0];
      if (hb0.etype == EVT_HANDBACK) begin
        found = 1'b1;
        if (hb0.snd_nxt != 32'h10fa || hb0.reason != HB_HOST) fail("HANDBACK fields");
        else $display("HANDBACK snd_nxt %08x as expected", hb0.snd_nxt);
      end
    end
    if (!found) fail("no HANDBACK event");

    // A send after handback is refused
    send.tag = 16'd4;
    words[0] = send;
    send_cmd(words, 1);
    wait_done(16'd4, ST_HANDED_BACK, '0, 1'b0);

    // Refuse a handback past the last session, which only a reduced build can address
    if (CfgSessions < 2 ** SidW) begin
      $display("step: handback past the last session");
      hb.tag   = 16'd5;
      hb.sid   = sid_t'(CfgSessions);
      words[0] = hb;
      send_cmd(words, 1);
      wait_done(16'd5, ST_BAD_FIELD, '0, 1'b0);
    end else begin
      $display("step: handback past the last session skipped, every session number is in range");
    end

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
