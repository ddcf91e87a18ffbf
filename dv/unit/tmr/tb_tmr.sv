// Timer unit testbench

`timescale 1ns / 1ps

module tb_tmr;
  import mz_pkg::*;

  `include "tmr_model.svh"

  localparam int unsigned Sessions = CfgSessions;
  localparam int unsigned TimerTick = 200;
  localparam int unsigned EventFrom = 100;
  localparam int unsigned EventTo = TimerTick - 24;
  localparam int unsigned EventGap = 12;
  localparam longint Watchdog = 3_000_000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.8695 clk = ~clk;

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_install_if install ();
  mz_txcommit_if txcommit ();
  mz_ackupd_if ackupd ();
  mz_tmr_req_if tmr_req ();
  mz_rtx_req_if rtx_req ();
  logic init_done;

  mz_tmr u_dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .tmr_req(tmr_req),
      .rtx_req(rtx_req)
  );

  // Sessions whose next segment the session table would hold back
  logic [Sessions-1:0] hold_bits = '0;

  assign tmr_req.persist_hold = hold_bits;

  tmr_model model;
  model_cfg_t mcfg;
  int errors = 0;
  longint cycles = 0;
  longint tb_now = 0;
  int tick_slack = 0;
  int ready_percent = 100;

  // Requests seen, by kind and reason
  int seen_tmr[4];
  int seen_reason[7];
  int seen_rtx[2];
  int seen_cwnd = 0;

  // Resends and timer requests by session, for the hand-computed checks
  bit [31:0] rtx_seqs[int][$];
  bit hand[int];
  int hand_tmr[int][$];
  longint hand_tmr_ticks[int][$];
  bit [31:0] hand_cwnd[int][$];
  int rtx_kinds[int][$];
  longint persist_ticks[int][$];
  int handbacks[int][$];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  task automatic apply_cfg();
    cfg.ready = 1'b1;
    cfg.enable = 1'b1;
    cfg.kill_all = 1'b0;
    cfg.kill_sess = '0;
    cfg.tod_offset = '0;
    cfg.timer_tick = 16'(TimerTick);
    cfg.rto_init = mcfg.rto_init;
    cfg.rto_min = mcfg.rto_min;
    cfg.rto_max = mcfg.rto_max;
    cfg.retry_limit = 8'(mcfg.retry_limit);
    cfg.delack = 16'(mcfg.delack);
    cfg.keepalive_idle = mcfg.ka_idle;
    cfg.keepalive_intvl = mcfg.ka_intvl;
    cfg.keepalive_probes = 8'(mcfg.ka_probes);
    cfg.persist = mcfg.persist;
    cfg.fire_wait_limit = 16'd2000;
    cfg.handback_drain_limit = 32'd100000;
    cfg.ts_shift = 32'd1;
    model.cfg = mcfg;
  endtask

  // ---------------------------------------------------------------------------
  // Time base: a timer tick every TimerTick cycles after reset
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst) begin
      cycles <= cycles + 1;
      if ((cycles + 1) % TimerTick == 0) begin
        tb_now <= tb_now + 1;
        model.tick(tb_now + 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output monitors, matched per session in order
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    tmr_req.ready <= ($urandom_range(99) < ready_percent);
    rtx_req.ready <= ($urandom_range(99) < ready_percent);
  end

  function automatic bit tick_ok(longint seen, longint expected);
    return seen >= expected && seen <= expected + tick_slack;
  endfunction

  always @(negedge clk) begin
    if (!rst && tmr_req.valid && tmr_req.ready && hand.exists(int'(tmr_req.sid))) begin
      hand_tmr[int'(tmr_req.sid)].push_back(
          (tmr_req.kind == TMR_HANDBACK) ? 16 + int'(tmr_req.reason) : int'(tmr_req.kind));
      hand_tmr_ticks[int'(tmr_req.sid)].push_back(tb_now);
      $display("[%0t] tick %0d sid %0d %s%s", $time, tb_now, tmr_req.sid, tmr_req.kind.name(),
               (tmr_req.kind == TMR_HANDBACK) ? {" ", tmr_req.reason.name()} : "");
    end else if (!rst && tmr_req.valid && tmr_req.ready) begin
      automatic int idx = -1;
      foreach (model.exp_tmr[i]) begin
        if (idx < 0 && model.exp_tmr[i].sid == int'(tmr_req.sid)) idx = i;
      end
      seen_tmr[tmr_req.kind]++;
      if (tmr_req.kind == TMR_HANDBACK) seen_reason[tmr_req.reason]++;
      if (tmr_req.kind == TMR_PERSIST) persist_ticks[int'(tmr_req.sid)].push_back(tb_now);
      if (tmr_req.kind == TMR_HANDBACK)
        handbacks[int'(tmr_req.sid)].push_back(int'(tmr_req.reason));
      if (idx < 0) begin
        $error("tb_tmr: unexpected timer request sid %0d kind %s reason %s at tick %0d",
               tmr_req.sid, tmr_req.kind.name(), tmr_req.reason.name(), tb_now);
        errors++;
      end else begin
        automatic exp_tmr_t e = model.exp_tmr[idx];
        model.exp_tmr.delete(idx);
        if (e.kind != int'(tmr_req.kind) || (e.kind == TMR_HANDBACK && e.reason != int'(tmr_req.reason))
            || !tick_ok(
                tb_now, e.tick
            )) begin
          $error(
              "tb_tmr: sid %0d timer request %s/%s at tick %0d, expected kind %0d reason %0d at tick %0d",
              tmr_req.sid, tmr_req.kind.name(), tmr_req.reason.name(), tb_now, e.kind, e.reason,
              e.tick);
          errors++;
        end else begin
          $display("[%0t] tick %0d sid %0d %s%s", $time, tb_now, tmr_req.sid, tmr_req.kind.name(),
                   (tmr_req.kind == TMR_HANDBACK) ? {" ", tmr_req.reason.name()} : "");
        end
      end
    end

    if (!rst && rtx_req.valid && rtx_req.ready && hand.exists(int'(rtx_req.sid))) begin
      rtx_seqs[int'(rtx_req.sid)].push_back(rtx_req.seq);
      rtx_kinds[int'(rtx_req.sid)].push_back(int'(rtx_req.kind));
      seen_rtx[rtx_req.kind]++;
      $display("[%0t] tick %0d sid %0d resend %s seq %0d", $time, tb_now, rtx_req.sid,
               rtx_req.kind.name(), rtx_req.seq);
    end else if (!rst && rtx_req.valid && rtx_req.ready) begin
      automatic int idx = -1;
      foreach (model.exp_rtx[i]) begin
        if (idx < 0 && model.exp_rtx[i].sid == int'(rtx_req.sid)) idx = i;
      end
      seen_rtx[rtx_req.kind]++;
      rtx_seqs[int'(rtx_req.sid)].push_back(rtx_req.seq);
      rtx_kinds[int'(rtx_req.sid)].push_back(int'(rtx_req.kind));
      if (idx < 0) begin
        $error("tb_tmr: unexpected resend sid %0d seq %0d %s at tick %0d", rtx_req.sid,
               rtx_req.seq, rtx_req.kind.name(), tb_now);
        errors++;
      end else begin
        automatic exp_rtx_t e = model.exp_rtx[idx];
        model.exp_rtx.delete(idx);
        if (e.seq != rtx_req.seq || e.kind != int'(rtx_req.kind) || !tick_ok(tb_now, e.tick)) begin
          $error(
              "tb_tmr: sid %0d resend %s seq %0d at tick %0d, expected kind %0d seq %0d at tick %0d",
              rtx_req.sid, rtx_req.kind.name(), rtx_req.seq, tb_now, e.kind, e.seq, e.tick);
          errors++;
        end else begin
          $display("[%0t] tick %0d sid %0d resend %s seq %0d", $time, tb_now, rtx_req.sid,
                   rtx_req.kind.name(), rtx_req.seq);
        end
      end
    end

    if (!rst && tmr_req.cwnd_valid && hand.exists(int'(tmr_req.cwnd_sid))) begin
      hand_cwnd[int'(tmr_req.cwnd_sid)].push_back(tmr_req.cwnd);
      seen_cwnd++;
    end else if (!rst && tmr_req.cwnd_valid) begin
      automatic int idx = -1;
      foreach (model.exp_cwnd[i]) begin
        if (idx < 0 && model.exp_cwnd[i].sid == int'(tmr_req.cwnd_sid)) idx = i;
      end
      seen_cwnd++;
      if (idx < 0) begin
        $error("tb_tmr: unexpected cwnd %0d for sid %0d at tick %0d", tmr_req.cwnd,
               tmr_req.cwnd_sid, tb_now);
        errors++;
      end else begin
        automatic exp_cwnd_t e = model.exp_cwnd[idx];
        model.exp_cwnd.delete(idx);
        if (e.cwnd != tmr_req.cwnd || !tick_ok(tb_now, e.tick)) begin
          $error("tb_tmr: sid %0d cwnd %0d at tick %0d, expected %0d at tick %0d",
                 tmr_req.cwnd_sid, tmr_req.cwnd, tb_now, e.cwnd, e.tick);
          errors++;
        end
      end
    end
  end

  // Requests the model expected long ago and never saw
  always @(negedge clk) begin
    if (model != null) begin
      foreach (model.exp_tmr[i]) begin
        if (tb_now > model.exp_tmr[i].tick + tick_slack + 1) begin
          $error("tb_tmr: missing timer request sid %0d kind %0d reason %0d of tick %0d",
                 model.exp_tmr[i].sid, model.exp_tmr[i].kind, model.exp_tmr[i].reason,
                 model.exp_tmr[i].tick);
          errors++;
          model.exp_tmr.delete(i);
          break;
        end
      end
      foreach (model.exp_rtx[i]) begin
        if (tb_now > model.exp_rtx[i].tick + tick_slack + 1) begin
          $error("tb_tmr: missing resend sid %0d seq %0d of tick %0d", model.exp_rtx[i].sid,
                 model.exp_rtx[i].seq, model.exp_rtx[i].tick);
          errors++;
          model.exp_rtx.delete(i);
          break;
        end
      end
      foreach (model.exp_cwnd[i]) begin
        if (tb_now > model.exp_cwnd[i].tick + tick_slack + 1) begin
          $error("tb_tmr: missing cwnd %0d for sid %0d of tick %0d", model.exp_cwnd[i].cwnd,
                 model.exp_cwnd[i].sid, model.exp_cwnd[i].tick);
          errors++;
          model.exp_cwnd.delete(i);
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven on the falling edge inside the event window of a tick
  // ---------------------------------------------------------------------------

  // Directed phases name sessions up to 12; smaller builds fold them, and
  // every phase leaves its sessions inactive
  function automatic int sid_of(int sid);
    return sid % Sessions;
  endfunction

  // Hold or release a session's next segment, in the design and the model
  task automatic set_hold(int sid, bit held);
    hold_bits[sid]  = held;
    model.hold[sid] = held;
  endtask

  task automatic slot();
    forever begin
      @(negedge clk);
      if ((cycles % TimerTick) >= EventFrom && (cycles % TimerTick) <= EventTo) break;
    end
  endtask

  task automatic gap();
    repeat (EventGap) @(negedge clk);
  endtask

  task automatic wait_ticks(int n);
    longint target = tb_now + n;
    while (tb_now < target) @(negedge clk);
  endtask

  function automatic logic [CmdMaxWords-1:0][AxiDataW-1:0] install_words(
      int sid, int mss, int floor_segs, bit [31:0] snd_nxt, bit [15:0] wnd);
    cmd_install_w0_t w0;
    cmd_install_w2_t w2;
    cmd_install_w3_t w3;
    logic [CmdMaxWords-1:0][AxiDataW-1:0] words = '0;
    w0 = '0;
    w0.opcode = OP_SESS_INSTALL;
    w0.words = 8'd8;
    w0.sid = sid_t'(sid);
    w0.mss = 16'(mss);
    w0.cwnd_floor = 8'(floor_segs);
    w2 = '0;
    w2.snd_nxt = snd_nxt;
    w3 = '0;
    w3.peer_wnd = wnd;
    words[0] = w0;
    words[2] = w2;
    words[3] = w3;
    return words;
  endfunction

  task automatic do_install(int sid, int mss, int floor_segs, bit [31:0] snd_nxt, bit [15:0] wnd);
    slot();
    install.valid = 1'b1;
    install.sid = sid_t'(sid);
    install.gen = '0;
    install.active = 1'b1;
    install.words = install_words(sid, mss, floor_segs, snd_nxt, wnd);
    model.install(sid, mss, floor_segs, snd_nxt, 32'(wnd));
    @(negedge clk);
    install.valid = 1'b0;
    gap();
  endtask

  task automatic do_release(int sid);
    slot();
    install.valid = 1'b1;
    install.sid = sid_t'(sid);
    install.active = 1'b0;
    install.words = '0;
    model.release_session(sid);
    @(negedge clk);
    install.valid = 1'b0;
    gap();
  endtask

  task automatic drive_commit(int sid, job_kind_e kind, bit [31:0] seq, int len,
                              bit [31:0] snd_nxt);
    txcommit.valid = 1'b1;
    txcommit.sid = sid_t'(sid);
    txcommit.kind = kind;
    txcommit.seq = seq;
    txcommit.pay_len = 16'(len);
    txcommit.pay_sum = '0;
    txcommit.tcp_flags = 8'h10;
    txcommit.snd_nxt = snd_nxt;
    txcommit.tsval = '0;
    model.commit(sid, snd_nxt, len != 0 && (kind == JOB_FIRE || kind == JOB_HOST_SEG),
                 len != 0 && kind == JOB_RESEND);
  endtask

  // New data of len bytes at the session's snd_nxt
  task automatic do_send(int sid, int len);
    bit [31:0] seq = model.sess[sid].nxt;
    slot();
    drive_commit(sid, JOB_HOST_SEG, seq, len, seq + len);
    @(negedge clk);
    txcommit.valid = 1'b0;
    gap();
  endtask

  task automatic do_ctrl(int sid);
    slot();
    drive_commit(sid, JOB_CTRL, model.sess[sid].nxt, 0, model.sess[sid].nxt);
    @(negedge clk);
    txcommit.valid = 1'b0;
    gap();
  endtask

  task automatic drive_segment(int sid, bit una_valid, bit [31:0] ack, bit [31:0] wnd, bit dup,
                               bit in_order, bit rst_flag, bit fin_flag);
    ackupd.valid = 1'b1;
    ackupd.sid = sid_t'(sid);
    ackupd.una_valid = una_valid;
    ackupd.snd_una = ack;
    ackupd.peer_wnd = wnd;
    ackupd.rcv_nxt = '0;
    ackupd.ts_recent = '0;
    ackupd.dup_ack = dup;
    ackupd.dup_count = '0;
    ackupd.ts_present = 1'b0;
    ackupd.ts_ecr = '0;
    ackupd.rtt_valid = 1'b0;
    ackupd.rtt_sample = '0;
    ackupd.data_in_order = in_order;
    ackupd.out_of_order = 1'b0;
    ackupd.rst = rst_flag;
    ackupd.fin = fin_flag;
    model.segment(sid, una_valid, ack, wnd, dup, in_order, rst_flag, fin_flag);
  endtask

  task automatic do_segment(int sid, bit una_valid, bit [31:0] ack, bit [31:0] wnd, bit dup,
                            bit in_order, bit rst_flag, bit fin_flag);
    slot();
    drive_segment(sid, una_valid, ack, wnd, dup, in_order, rst_flag, fin_flag);
    @(negedge clk);
    ackupd.valid = 1'b0;
    gap();
  endtask

  // Acknowledge up to ack with an open window
  task automatic do_ack(int sid, bit [31:0] ack);
    do_segment(sid, 1'b1, ack, 32'd65535, 1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic do_dup(int sid);
    do_segment(sid, 1'b0, model.sess[sid].una, 32'd65535, 1'b1, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic do_data(int sid);
    do_segment(sid, 1'b0, model.sess[sid].una, 32'd65535, 1'b0, 1'b1, 1'b0, 1'b0);
  endtask

  task automatic do_ddr_error(int sid);
    slot();
    rtx_req.err_valid = 1'b1;
    rtx_req.err_sid   = sid_t'(sid);
    model.ddr_error(sid);
    @(negedge clk);
    rtx_req.err_valid = 1'b0;
    gap();
  endtask

  task automatic set_keepalive(bit [31:0] idle);
    slot();
    mcfg.ka_idle = idle;
    apply_cfg();
    gap();
  endtask

  // Check an interval against a hand-computed value as well as the model
  task automatic expect_rto_after(int sid, longint start, longint interval);
    longint deadline = start + interval;
    while (tb_now <= deadline + 1) begin
      @(negedge clk);
      if (rtx_req.valid && rtx_req.ready && int'(rtx_req.sid) == sid && rtx_req.kind == RTX_RTO) begin
        if (tb_now != deadline) begin
          $error("tb_tmr: sid %0d timeout after %0d ticks, expected %0d", sid, tb_now - start,
                 interval);
          errors++;
        end else begin
          $display("tb_tmr: sid %0d timeout after %0d ticks as computed", sid, interval);
        end
        return;
      end
    end
    $error("tb_tmr: sid %0d no timeout %0d ticks after tick %0d", sid, interval, start);
    errors++;
  endtask

  task automatic drain(int ticks);
    wait_ticks(ticks);
    if (model.exp_tmr.size() != 0 || model.exp_rtx.size() != 0 || model.exp_cwnd.size() != 0) begin
      $error("tb_tmr: %0d timer requests, %0d resends and %0d cwnd updates still expected",
             model.exp_tmr.size(), model.exp_rtx.size(), model.exp_cwnd.size());
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed phases
  // ---------------------------------------------------------------------------

  task automatic phase_timeout();
    longint start;
    $display("tb_tmr: phase timeout, backoff and retry limit");
    do_install(sid_of(1), 1000, 2, 32'd1000, 16'd65535);
    do_send(sid_of(1), 1000);
    start = tb_now;
    expect_rto_after(sid_of(1), start, 40);
    expect_rto_after(sid_of(1), start + 40, 80);
    expect_rto_after(sid_of(1), start + 120, 160);
    wait_ticks(302);
    if (model.sess[sid_of(1)].active) begin
      $error("tb_tmr: model kept session 1 after the retry limit");
      errors++;
    end
    drain(2);
  endtask

  task automatic phase_rtt();
    longint start;
    $display("tb_tmr: phase RTT samples and timeout value");
    do_install(sid_of(2), 500, 0, 32'h7fff_ff00, 16'd65535);
    do_send(sid_of(2), 500);
    wait_ticks(10);
    do_ack(sid_of(2), model.sess[sid_of(2)].nxt);
    // One sample of 10 ticks: SRTT 10, RTTVAR 5, RTO 10 + 20
    do_send(sid_of(2), 500);
    start = tb_now;
    expect_rto_after(sid_of(2), start, 30);
    do_ack(sid_of(2), model.sess[sid_of(2)].nxt);
    do_send(sid_of(2), 500);
    wait_ticks(20);
    do_ack(sid_of(2), model.sess[sid_of(2)].nxt);
    // Second sample of 20 ticks: RTTVAR*4 25, SRTT*8 90, RTO 11 + 25
    do_send(sid_of(2), 300);
    start = tb_now;
    expect_rto_after(sid_of(2), start, 36);
    do_ack(sid_of(2), model.sess[sid_of(2)].nxt);
    // Samples below the floor clamp to RTO_MIN
    repeat (6) begin
      do_send(sid_of(2), 100);
      wait_ticks(1);
      do_ack(sid_of(2), model.sess[sid_of(2)].nxt);
    end
    do_send(sid_of(2), 100);
    start = tb_now;
    expect_rto_after(sid_of(2), start, model.sess[sid_of(2)].rto);
    do_ack(sid_of(2), model.sess[sid_of(2)].nxt);
    drain(2);
    do_release(sid_of(2));
  endtask

  task automatic phase_newreno();
    bit [31:0] base = 32'hffff_f000;
    $display("tb_tmr: phase fast retransmit, partial and full acknowledgment, avoidance");
    do_install(sid_of(3), 1000, 0, base, 16'd65535);
    repeat (6) do_send(sid_of(3), 1000);
    do_ack(sid_of(3), base + 1000);
    do_dup(sid_of(3));
    do_dup(sid_of(3));
    do_dup(sid_of(3));
    do_dup(sid_of(3));
    do_ack(sid_of(3), base + 3000);
    do_ack(sid_of(3), base + 3500);
    do_ack(sid_of(3), base + 6000);
    // Congestion avoidance by byte counting
    repeat (8) do_send(sid_of(3), 1000);
    for (int i = 1; i <= 8; i++) do_ack(sid_of(3), base + 6000 + i * 1000);
    drain(2);
    // Third duplicate below the floor: the window stays at the floor
    do_install(sid_of(12), 1000, 20, 32'd0, 16'd65535);
    repeat (4) do_send(sid_of(12), 1000);
    repeat (3) do_dup(sid_of(12));
    do_ack(sid_of(12), 32'd4000);
    drain(2);
    do_release(sid_of(3));
    do_release(sid_of(12));
  endtask

  task automatic phase_delack();
    $display("tb_tmr: phase delayed acknowledgment");
    do_install(sid_of(4), 1460, 0, 32'd0, 16'd65535);
    do_data(sid_of(4));
    wait_ticks(12);
    do_data(sid_of(4));
    do_data(sid_of(4));
    do_data(sid_of(4));
    do_ctrl(sid_of(4));
    wait_ticks(12);
    do_data(sid_of(4));
    do_send(sid_of(4), 100);
    wait_ticks(12);
    do_ack(sid_of(4), 32'd100);
    drain(2);
    do_release(sid_of(4));
  endtask

  task automatic phase_persist();
    $display("tb_tmr: phase persist probes");
    do_install(sid_of(5), 1000, 0, 32'd5000, 16'd0);
    set_hold(sid_of(5), 1'b1);
    wait_ticks(8 + 16 + 32 + 64 + 3);
    do_segment(sid_of(5), 1'b0, 32'd5000, 32'd4096, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_ticks(200);
    do_segment(sid_of(5), 1'b0, 32'd5000, 32'd0, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_ticks(20);
    do_send(sid_of(5), 10);
    wait_ticks(10);
    do_segment(sid_of(5), 1'b1, 32'd5010, 32'd0, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_ticks(10);
    set_hold(sid_of(5), 1'b0);
    drain(2);
    do_release(sid_of(5));
  endtask

  // Compare a session's resends against a hand-written list
  task automatic check_resends(int sid, bit [31:0] seqs[$], int kind, string what);
    if (rtx_seqs[sid].size() != seqs.size()) begin
      $error("tb_tmr: %s: %0d resends, expected %0d", what, rtx_seqs[sid].size(), seqs.size());
      errors++;
      return;
    end
    foreach (seqs[i]) begin
      if (rtx_seqs[sid][i] != seqs[i] || rtx_kinds[sid][i] != kind) begin
        $error("tb_tmr: %s: resend %0d at seq %0d kind %0d, expected seq %0d kind %0d", what, i,
               rtx_seqs[sid][i], rtx_kinds[sid][i], seqs[i], kind);
        errors++;
      end
    end
    $display("tb_tmr: %s: %0d resends as computed", what, seqs.size());
  endtask

  task automatic phase_go_back_n();
    int sid = sid_of(13);
    bit [31:0] base = 32'hffff_fc00;
    $display("tb_tmr: phase go-back-N after a timeout");
    do_install(sid, 1000, 0, base, 16'd65535);
    rtx_seqs[sid].delete();
    rtx_kinds[sid].delete();
    repeat (5) do_send(sid, 1000);
    // Segments 1 to 3 are lost: one timeout, then one resend per ACK below the recovery point
    wait_ticks(41);
    repeat (3) do_dup(sid);
    do_ack(sid, base + 1000);
    do_ack(sid, base + 2000);
    do_ack(sid, base + 3000);
    do_ack(sid, base + 5000);
    drain(2);
    check_resends(sid, '{base, base + 1000, base + 2000, base + 3000}, RTX_RTO, "go-back-N");
    // A new loss after recovery goes back to fast retransmit
    repeat (4) do_send(sid, 1000);
    do_ack(sid, base + 6000);
    repeat (3) do_dup(sid);
    do_ack(sid, base + 9000);
    drain(2);
    if (rtx_kinds[sid].size() != 5 || rtx_kinds[sid][4] != RTX_FAST) begin
      $error("tb_tmr: go-back-N: no fast retransmit after the recovery point");
      errors++;
    end
    do_release(sid);
  endtask

  task automatic phase_persist_small();
    int sid = sid_of(14);
    longint start;
    $display("tb_tmr: phase persist with a window under one segment");
    do_install(sid, 1000, 0, 32'd7000, 16'd65535);
    persist_ticks[sid].delete();
    do_send(sid, 1000);
    // Everything acknowledged with 300 bytes of window and a segment held: PERSIST
    // ticks from the next visit, then a cut segment
    set_hold(sid, 1'b1);
    do_segment(sid, 1'b1, 32'd8000, 32'd300, 1'b0, 1'b0, 1'b0, 1'b0);
    start = tb_now;
    wait_ticks(10);
    do_send(sid, 300);
    do_segment(sid, 1'b1, 32'd8300, 32'd300, 1'b0, 1'b0, 1'b0, 1'b0);
    // The window stays short, so the interval has doubled
    wait_ticks(18);
    do_segment(sid, 1'b1, 32'd8300, 32'd65535, 1'b0, 1'b0, 1'b0, 1'b0);
    do_segment(sid, 1'b1, 32'd8300, 32'd200, 1'b0, 1'b0, 1'b0, 1'b0);
    wait_ticks(10);
    set_hold(sid, 1'b0);
    drain(2);
    if (persist_ticks[sid].size() != 3) begin
      $error("tb_tmr: persist: %0d expiries, expected 3", persist_ticks[sid].size());
      errors++;
    end else if (persist_ticks[sid][0] - start > 8 + 2 ||
                 persist_ticks[sid][1] - persist_ticks[sid][0] < 16 ||
                 persist_ticks[sid][2] - persist_ticks[sid][1] < 8) begin
      $error("tb_tmr: persist: expiries at ticks %0d, %0d, %0d after %0d", persist_ticks[sid][0],
             persist_ticks[sid][1], persist_ticks[sid][2], start);
      errors++;
    end else begin
      $display("tb_tmr: persist: expiries after 8, then a doubled interval, then 8 again");
    end
    do_release(sid);
  endtask

  task automatic phase_fin_drain();
    int sid = sid_of(15);
    $display("tb_tmr: phase timers after a FIN");
    do_install(sid, 1000, 0, 32'd100, 16'd65535);
    rtx_seqs[sid].delete();
    rtx_kinds[sid].delete();
    handbacks[sid].delete();
    do_send(sid, 1000);
    do_segment(sid, 1'b0, 32'd100, 32'd65535, 1'b0, 1'b1, 1'b0, 1'b1);
    do_segment(sid, 1'b0, 32'd100, 32'd65535, 1'b0, 1'b0, 1'b0, 1'b1);
    // The timeout still resends while the message drains, then RST stops the session
    wait_ticks(42);
    do_segment(sid, 1'b0, 32'd100, 32'd65535, 1'b0, 1'b0, 1'b1, 1'b0);
    drain(2);
    check_resends(sid, '{32'd100}, RTX_RTO, "FIN drain");
    if (handbacks[sid].size() != 2 || handbacks[sid][0] != HB_FIN || handbacks[sid][1] != HB_RST)
    begin
      $error("tb_tmr: FIN drain: %0d handback requests, expected FIN then RST",
             handbacks[sid].size());
      errors++;
    end
    do_release(sid);
  endtask

  task automatic phase_handback();
    $display("tb_tmr: phase handback requests");
    do_install(sid_of(6), 1000, 0, 32'd0, 16'd65535);
    do_install(sid_of(7), 1000, 0, 32'd0, 16'd65535);
    do_install(sid_of(8), 1000, 0, 32'd0, 16'd65535);
    do_install(sid_of(9), 1000, 0, 32'd0, 16'd65535);
    do_send(sid_of(6), 500);
    do_segment(sid_of(6), 1'b0, 32'd0, 32'd65535, 1'b0, 1'b0, 1'b1, 1'b0);
    do_segment(sid_of(6), 1'b0, 32'd0, 32'd65535, 1'b0, 1'b1, 1'b1, 1'b0);
    do_segment(sid_of(7), 1'b0, 32'd0, 32'd65535, 1'b0, 1'b1, 1'b0, 1'b1);
    // Two error responses for one ring, back to back
    slot();
    rtx_req.err_valid = 1'b1;
    rtx_req.err_sid   = sid_t'(sid_of(8));
    model.ddr_error(sid_of(8));
    @(negedge clk);
    model.ddr_error(sid_of(8));
    @(negedge clk);
    rtx_req.err_valid = 1'b0;
    gap();
    do_send(sid_of(9), 1000);
    do_release(sid_of(9));
    wait_ticks(60);
    do_install(sid_of(9), 1000, 0, 32'd0, 16'd65535);
    do_ddr_error(sid_of(9));
    do_ddr_error(sid_of(9));
    drain(2);
  endtask

  task automatic phase_keepalive();
    $display("tb_tmr: phase keepalive");
    set_keepalive(32'd30);
    do_install(sid_of(10), 1000, 0, 32'd0, 16'd65535);
    do_install(sid_of(11), 1000, 0, 32'd0, 16'd65535);
    wait_ticks(40);
    do_data(sid_of(11));
    wait_ticks(100);
    drain(2);
    set_keepalive(32'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Commits and segment facts at the full rate, checked by hand
  // ---------------------------------------------------------------------------

  // A frame of 11 beats leaves every 11 cycles, and the receive path can
  // report a minimal segment every 8 cycles
  localparam int FrameCycles = 11;
  localparam int SegmentCycles = 8;

  task automatic hand_install(int sid, int mss, bit [31:0] snd_nxt);
    hand[sid] = 1'b1;
    hand_tmr[sid].delete();
    hand_tmr_ticks[sid].delete();
    hand_cwnd[sid].delete();
    rtx_seqs[sid].delete();
    rtx_kinds[sid].delete();
    slot();
    install.valid = 1'b1;
    install.sid = sid_t'(sid);
    install.gen = '0;
    install.active = 1'b1;
    install.words = install_words(sid, mss, 0, snd_nxt, 16'd65535);
    @(negedge clk);
    install.valid = 1'b0;
    gap();
  endtask

  task automatic hand_release(int sid);
    slot();
    install.valid = 1'b1;
    install.sid = sid_t'(sid);
    install.active = 1'b0;
    install.words = '0;
    @(negedge clk);
    install.valid = 1'b0;
    gap();
    hand.delete(sid);
  endtask

  // Drive one cycle of a commit and of segment facts, either of them optional
  task automatic hand_cycle(bit commit, int commit_sid, bit [31:0] seq, int len, bit ack,
                            int ack_sid, bit una_valid, bit [31:0] una, bit dup, bit in_order,
                            bit rst_flag, bit fin_flag);
    txcommit.valid = commit;
    txcommit.sid = sid_t'(commit_sid);
    txcommit.kind = JOB_FIRE;
    txcommit.seq = seq;
    txcommit.pay_len = 16'(len);
    txcommit.pay_sum = '0;
    txcommit.tcp_flags = 8'h18;
    txcommit.snd_nxt = seq + len;
    txcommit.tsval = '0;
    ackupd.valid = ack;
    ackupd.sid = sid_t'(ack_sid);
    ackupd.una_valid = una_valid;
    ackupd.snd_una = una;
    ackupd.peer_wnd = 32'd65535;
    ackupd.rcv_nxt = '0;
    ackupd.ts_recent = '0;
    ackupd.dup_ack = dup;
    ackupd.dup_count = '0;
    ackupd.ts_present = 1'b0;
    ackupd.ts_ecr = '0;
    ackupd.rtt_valid = 1'b0;
    ackupd.rtt_sample = '0;
    ackupd.data_in_order = in_order;
    ackupd.out_of_order = 1'b0;
    ackupd.rst = rst_flag;
    ackupd.fin = fin_flag;
    @(negedge clk);
    txcommit.valid = 1'b0;
    ackupd.valid   = 1'b0;
  endtask

  task automatic hand_segment(int sid, bit una_valid, bit [31:0] una, bit dup, bit in_order,
                              bit rst_flag, bit fin_flag);
    hand_cycle(1'b0, 0, '0, 0, 1'b1, sid, una_valid, una, dup, in_order, rst_flag, fin_flag);
    repeat (SegmentCycles - 1) @(negedge clk);
  endtask

  task automatic hand_error(string what);
    $error("tb_tmr: %s", what);
    errors++;
  endtask

  task automatic expect_no_resend(int sid, int ticks, string what);
    int earlier = rtx_seqs[sid].size();
    wait_ticks(ticks);
    if (rtx_seqs[sid].size() != earlier)
      hand_error($sformatf("%s: resend after every byte was acknowledged", what));
  endtask

  task automatic expect_cwnd(int sid, bit [31:0] cwnd, string what);
    if (hand_cwnd[sid].size() == 0 || hand_cwnd[sid][$] != cwnd) begin
      hand_error($sformatf(
                 "%s: window %0d after updates %p, expected %0d",
                 what,
                 (hand_cwnd[sid].size() == 0) ? 0 : hand_cwnd[sid][$],
                 hand_cwnd[sid],
                 cwnd
                 ));
    end else begin
      $display("tb_tmr: %s: window %0d as computed, %0d updates", what, cwnd,
               hand_cwnd[sid].size());
    end
  endtask

  // Thirty 11-beat frames back to back: the first is timed, the last sets snd_nxt
  task automatic phase_full_rate_commits();
    int sid = sid_of(24);
    bit [31:0] base = 32'hffff_f000;
    longint start;
    $display("tb_tmr: phase thirty frames back to back");
    hand_install(sid, 1000, base);
    slot();
    start = tb_now;
    for (int i = 0; i < 30; i++) begin
      hand_cycle(1'b1, sid, base + 32'(i * 100), 100, 1'b0, 0, 1'b0, '0, 1'b0, 1'b0, 1'b0, 1'b0);
      repeat (FrameCycles - 1) @(negedge clk);
    end

    // One ACK of all 3000 bytes 10 ticks after the first frame. Slow start
    // adds one mss: 10 * 1000 + 1000. The sample of 10 ticks gives SRTT 10,
    // RTTVAR 5 and RTO 10 + 4 * 5 = 30.
    wait_ticks(int'(start + 10 - tb_now));
    slot();
    hand_segment(sid, 1'b1, base + 32'd3000, 1'b0, 1'b0, 1'b0, 1'b0);
    gap();
    expect_cwnd(sid, 32'd11000, "thirty frames");
    expect_no_resend(sid, 40, "thirty frames");

    slot();
    hand_cycle(1'b1, sid, base + 32'd3000, 100, 1'b0, 0, 1'b0, '0, 1'b0, 1'b0, 1'b0, 1'b0);
    start = tb_now;
    expect_rto_after(sid, start, 30);
    hand_release(sid);
  endtask

  // Frames every 11 cycles and an ACK of one segment every 8 cycles, spread
  // over the given sessions in turn. Each ACK covers one mss in slow start,
  // so every session ends at 10 + segs segments of window.
  task automatic full_rate_stream(int sids[$], int segs, string what);
    bit [31:0] base[$];
    int sent[$];
    int acked[$];
    int next_commit = 0;
    int next_ack = 0;
    int done = 0;
    int n = 0;
    foreach (sids[i]) begin
      base.push_back(32'h7fff_c000 + 32'(i) * 32'h0100_0000);
      sent.push_back(0);
      acked.push_back(0);
      hand_install(sids[i], 1000, base[i]);
    end
    slot();
    while (done < sids.size()) begin
      bit do_commit = 1'b0;
      bit do_ack = 1'b0;
      int ci = next_commit % sids.size();
      int ai = next_ack % sids.size();
      if (n % FrameCycles == 0 && sent[ci] < segs) begin
        do_commit = 1'b1;
        next_commit++;
      end
      // Start the ACKs once the first 4 frames of every session have left
      if (n % SegmentCycles == 0 && n >= 4 * sids.size() * FrameCycles && acked[ai] < sent[ai]) begin
        do_ack = 1'b1;
        next_ack++;
      end
      hand_cycle(do_commit, sids[ci], base[ci] + 32'(sent[ci] * 1000), 1000, do_ack, sids[ai], 1'b1,
                 base[ai] + 32'((acked[ai] + 1) * 1000), 1'b0, 1'b0, 1'b0, 1'b0);
      if (do_commit) sent[ci]++;
      if (do_ack) begin
        acked[ai]++;
        if (acked[ai] == segs) done++;
      end
      n++;
    end
    // Let the last operation of every session leave the pipeline
    repeat (4 * FrameCycles) @(negedge clk);
    foreach (sids[i]) expect_cwnd(sids[i], 32'(10000 + segs * 1000), what);
    foreach (sids[i]) expect_no_resend(sids[i], (i == 0) ? 40 : 0, what);
    foreach (sids[i]) hand_release(sids[i]);
  endtask

  // Fast retransmit on the third duplicate, then partial ACKs of one
  // segment every 8 cycles and a full ACK
  task automatic phase_full_rate_recovery();
    int sid = sid_of(25);
    bit [31:0] base = 32'h0000_1000;
    int seen_seqs;
    $display("tb_tmr: phase fast retransmit and partial ACKs at the full rate");
    hand_install(sid, 1000, base);
    slot();
    for (int i = 0; i < 10; i++) begin
      hand_cycle(1'b1, sid, base + 32'(i * 1000), 1000, 1'b0, 0, 1'b0, '0, 1'b0, 1'b0, 1'b0, 1'b0);
      repeat (FrameCycles - 1) @(negedge clk);
    end
    wait_ticks(2);
    slot();

    // ACK of segment 1: 11000. Third duplicate: flight 9000, ssthresh 4500,
    // window 4500 + 3 * 1000. Two more duplicates inflate it to 9500.
    hand_segment(sid, 1'b1, base + 32'd1000, 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (5) hand_segment(sid, 1'b0, base + 32'd1000, 1'b1, 1'b0, 1'b0, 1'b0);

    // Each partial ACK takes 1000 off and gives one mss back, so the window
    // stays at 9500, and the full ACK deflates it to ssthresh
    for (int i = 2; i <= 9; i++)
      hand_segment(sid, 1'b1, base + 32'(i * 1000), 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (60) @(negedge clk);
    hand_segment(sid, 1'b1, base + 32'd10000, 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (4 * FrameCycles) @(negedge clk);

    if (!(7500 inside {hand_cwnd[sid]}) || !(9500 inside {hand_cwnd[sid]})) begin
      hand_error($sformatf("recovery: windows %p, expected 7500 and 9500 on the way", hand_cwnd[sid]
                 ));
    end
    expect_cwnd(sid, 32'd4500, "recovery");
    seen_seqs = rtx_seqs[sid].size();
    if (seen_seqs < 2 || rtx_seqs[sid][0] != base + 32'd1000 || rtx_seqs[sid][$] != base + 32'd9000) begin
      hand_error($sformatf(
                 "recovery: resends %p, expected %0d first and %0d last",
                 rtx_seqs[sid],
                 base + 32'd1000,
                 base + 32'd9000
                 ));
    end else begin
      for (int i = 1; i < seen_seqs; i++) begin
        if (!tmr_model::serial_ge(
                rtx_seqs[sid][i], rtx_seqs[sid][i-1] + 32'd1000
            ) || rtx_kinds[sid][i] != RTX_FAST) begin
          hand_error($sformatf("recovery: resends %p out of order", rtx_seqs[sid]));
          break;
        end
      end
      $display("tb_tmr: recovery: %0d resends from %0d to %0d", seen_seqs, rtx_seqs[sid][0],
               rtx_seqs[sid][$]);
    end
    expect_no_resend(sid, 40, "recovery");
    hand_release(sid);
  endtask

  // Five in-order segments 8 cycles apart, then a FIN and a RST
  task automatic phase_full_rate_delack();
    int sid = sid_of(26);
    longint start;
    int immediate = 0;
    $display("tb_tmr: phase in-order segments, FIN and RST at the full rate");
    hand_install(sid, 1000, 32'd500);
    slot();
    start = tb_now;
    repeat (5) hand_segment(sid, 1'b0, 32'd500, 1'b0, 1'b1, 1'b0, 1'b0);
    wait_ticks(2);
    immediate = hand_tmr[sid].size();

    // The fifth segment is odd, so the delayed ACK follows DELACK ticks later
    wait_ticks(int'(mcfg.delack) + 2);
    if (immediate < 1 || immediate > 2 || hand_tmr[sid].size() != immediate + 1
        || hand_tmr_ticks[sid][$] < start + mcfg.delack || hand_tmr_ticks[sid][$] > start + mcfg.delack + 1) begin
      hand_error($sformatf(
                 "in-order: %0d ACK_NOW at once and requests %p at ticks %p from tick %0d",
                 immediate,
                 hand_tmr[sid],
                 hand_tmr_ticks[sid],
                 start
                 ));
    end else begin
      $display("tb_tmr: in-order: %0d ACK_NOW at once, one after the delay", immediate);
    end
    foreach (hand_tmr[sid][i]) begin
      if (hand_tmr[sid][i] != TMR_ACK_NOW) hand_error("in-order: a request other than ACK_NOW");
    end

    hand_tmr[sid].delete();
    slot();
    hand_segment(sid, 1'b0, 32'd500, 1'b0, 1'b0, 1'b0, 1'b1);
    hand_segment(sid, 1'b0, 32'd500, 1'b0, 1'b0, 1'b1, 1'b0);
    wait_ticks(2);
    if (hand_tmr[sid].size() != 2 || hand_tmr[sid][0] != 16 + HB_FIN || hand_tmr[sid][1] != 16 + HB_RST) begin
      hand_error($sformatf(
                 "FIN and RST: requests %p, expected the FIN then the RST handback", hand_tmr[sid]
                 ));
    end else begin
      $display("tb_tmr: FIN and RST 8 cycles apart: both handed back in order");
    end
    hand_release(sid);
  endtask

  task automatic phase_full_rate();
    int many[$];
    phase_full_rate_commits();
    $display("tb_tmr: phase frames and ACKs of one session at the full rate");
    full_rate_stream('{sid_of(27)}, 40, "one session");
    $display("tb_tmr: phase frames and ACKs of three sessions at the full rate");
    many = '{sid_of(28), sid_of(29), sid_of(30)};
    if (Sessions < 8) many = '{sid_of(1), sid_of(2)};
    full_rate_stream(many, 20, "three sessions");
    phase_full_rate_recovery();
    phase_full_rate_delack();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic on a group of sessions
  // ---------------------------------------------------------------------------

  task automatic phase_random(int events);
    localparam int First = (Sessions >= 24) ? 16 : 0;
    localparam int Count = (Sessions >= 8) ? 8 : Sessions;
    $display("tb_tmr: phase random traffic, %0d events", events);
    mcfg.ka_idle = 200;
    slot();
    apply_cfg();
    tick_slack = 1;
    ready_percent = 70;
    for (int s = First; s < First + Count; s++) begin
      do_install(s, $urandom_range(1460, 200), $urandom_range(3, 0), $urandom(), 16'd65535);
    end
    for (int n = 0; n < events; n++) begin
      int sid = First + $urandom_range(Count - 1);
      tmr_session s = model.sess[sid];
      int pick = $urandom_range(99);
      if (n % 500 == 0) $display("tb_tmr: random event %0d at tick %0d", n, tb_now);
      if (!s.active) begin
        do_install(sid, $urandom_range(1460, 200), $urandom_range(3, 0), $urandom(), 16'd65535);
      end else if (pick < 25) begin
        if (tmr_model::span(s.nxt, s.una) < 40000) do_send(sid, $urandom_range(s.mss, 1));
      end else if (pick < 45) begin
        if (s.nxt != s.una) begin
          bit [31:0] ack = s.una + $urandom_range(32'(tmr_model::span(s.nxt, s.una)), 1);
          do_segment(sid, 1'b1, ack, ($urandom_range(9) == 0) ? 32'd0 : 32'd65535, 1'b0,
                     $urandom_range(3) == 0, 1'b0, 1'b0);
        end
      end else if (pick < 65) begin
        if (s.nxt != s.una) do_dup(sid);
      end else if (pick < 75) begin
        do_data(sid);
      end else if (pick < 80) begin
        do_ctrl(sid);
      end else if (pick < 84) begin
        slot();
        drive_commit(sid, JOB_RESEND, s.una, (s.nxt != s.una) ? 1 : 0, s.nxt);
        @(negedge clk);
        txcommit.valid = 1'b0;
        gap();
      end else if (pick < 85) begin
        case ($urandom_range(
            3
        ))
          0: do_segment(sid, 1'b0, s.una, 32'd65535, 1'b0, 1'b0, 1'b1, 1'b0);
          1: do_segment(sid, 1'b0, s.una, 32'd65535, 1'b0, 1'b0, 1'b0, 1'b1);
          2: do_ddr_error(sid);
          default: do_release(sid);
        endcase
      end else if (pick < 88) begin
        // Segment facts and a commit of one session in one cycle; the
        // segment goes first and the commit waits for its write
        slot();
        drive_segment(sid, 1'b0, s.una, 32'd65535, 1'b0, 1'b1, 1'b0, 1'b0);
        drive_commit(sid, JOB_CTRL, s.nxt, 0, s.nxt);
        @(negedge clk);
        ackupd.valid   = 1'b0;
        txcommit.valid = 1'b0;
        gap();
      end else if (pick < 91) begin
        // Segment facts and a commit of two sessions in one cycle
        int other = First + ((sid - First + 1) % Count);
        if (model.sess[other].active) begin
          slot();
          drive_segment(sid, 1'b0, s.una, 32'd65535, 1'b0, 1'b1, 1'b0, 1'b0);
          drive_commit(other, JOB_CTRL, model.sess[other].nxt, 0, model.sess[other].nxt);
          @(negedge clk);
          ackupd.valid   = 1'b0;
          txcommit.valid = 1'b0;
          gap();
        end
      end else begin
        wait_ticks($urandom_range(12, 1));
      end
    end
    wait_ticks(4);
    for (int s = First; s < First + Count; s++) do_release(s);
    drain(3);
    ready_percent = 100;
    tick_slack = 0;
    mcfg.ka_idle = 0;
    slot();
    apply_cfg();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    automatic int init_cycles = 0;
    automatic int random_events = 3000;
    void'($value$plusargs("events=%d", random_events));

    model = new(Sessions);
    mcfg.rto_init = 40;
    mcfg.rto_min = 6;
    mcfg.rto_max = 300;
    mcfg.retry_limit = 4;
    mcfg.delack = 10;
    mcfg.ka_idle = 0;
    mcfg.ka_intvl = 20;
    mcfg.ka_probes = 3;
    mcfg.persist = 8;
    apply_cfg();

    install.valid = 1'b0;
    install.sid = '0;
    install.gen = '0;
    install.active = 1'b0;
    install.words = '0;
    txcommit.valid = 1'b0;
    ackupd.valid = 1'b0;
    rtx_req.err_valid = 1'b0;
    rtx_req.err_sid = '0;

    repeat (5) @(negedge clk);
    rst = 1'b0;

    // Initialization sweep
    while (!init_done) begin
      @(negedge clk);
      init_cycles++;
      if (tmr_req.valid || rtx_req.valid || tmr_req.cwnd_valid) begin
        $error("tb_tmr: output before init_done");
        errors++;
      end
    end
    $display("tb_tmr: init_done after %0d cycles", init_cycles);
    if (init_cycles > Sessions + 4) begin
      $error("tb_tmr: initialization took %0d cycles for %0d sessions", init_cycles, Sessions);
      errors++;
    end

    phase_timeout();
    phase_rtt();
    phase_newreno();
    phase_delack();
    phase_persist();
    phase_handback();
    phase_keepalive();
    phase_go_back_n();
    phase_persist_small();
    phase_fin_drain();
    phase_full_rate();
    phase_random(random_events);

    // Every kind of request must have been seen
    $display(
        "tb_tmr: seen ACK_NOW %0d PERSIST %0d KEEPALIVE %0d HANDBACK %0d FAST %0d RTO %0d cwnd %0d",
        seen_tmr[TMR_ACK_NOW], seen_tmr[TMR_PERSIST], seen_tmr[TMR_KEEPALIVE],
        seen_tmr[TMR_HANDBACK], seen_rtx[RTX_FAST], seen_rtx[RTX_RTO], seen_cwnd);
    if (seen_tmr[TMR_ACK_NOW] == 0 || seen_tmr[TMR_PERSIST] == 0 || seen_tmr[TMR_KEEPALIVE] == 0 ||
        seen_rtx[RTX_FAST] == 0 || seen_rtx[RTX_RTO] == 0 || seen_cwnd == 0) begin
      $error("tb_tmr: a request kind was never exercised");
      errors++;
    end
    for (int r = HB_RST; r <= HB_DDR_ERROR; r++) begin
      if (seen_reason[r] == 0) begin
        $error("tb_tmr: no handback with reason %0d", r);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    wait (cycles > Watchdog);
    $error("tb_tmr: watchdog expired after %0d cycles", Watchdog);
    $display("TEST FAILED");
    $finish;
  end
endmodule
