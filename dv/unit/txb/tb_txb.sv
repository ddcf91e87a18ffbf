// Frame builder unit testbench

module tb_txb;
  import mz_pkg::*;

  `include "txb_job.svh"

  localparam int unsigned KillSid = 63;
  localparam int unsigned HbufBytes = 65536;
  localparam int unsigned CsumBeat = 6;
  localparam longint WatchdogCycles = 20000;

  // Clock, reset and time
  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cyc = 0;
  ptp_t   ptp_time = '0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    ptp_time <= ptp_time + 80'd2;
  end

  // Channels
  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_job_if job ();
  mz_frame_done_if frame_done ();
  mz_tpl_rd_if tpl_rd ();
  mz_hbuf_rd_if hbuf ();
  mz_ring_wr_if ring_wr ();
  mz_resend_if resend ();
  mz_ks_rd_if ks_fire ();
  mz_ks_job_if ks_job ();
  mz_rec_if rec ();
  mz_tag_if tag ();
  mz_hs_tag_if hs_tag ();

  // Fires here are plain, so the fire keystream and tag ports stay idle
  assign ks_fire.gnt = 1'b0;
  assign ks_fire.rsp = 1'b0;
  assign ks_fire.data = '0;
  assign ks_fire.clear = 1'b0;
  assign ks_fire.clear_sid = '0;
  assign ks_fire.clear_slot = 1'b0;
  assign ks_fire.built = 1'b0;
  assign ks_fire.built_sid = '0;
  assign ks_fire.built_slot = 1'b0;
  assign ks_fire.built_rec = '0;
  assign tag.valid = 1'b0;
  assign tag.id = '0;
  assign tag.alt = 1'b0;
  assign tag.gcm_tag = '0;
  assign tag.tcp_sum = '0;
  assign tag.stale = 1'b0;
  assign tpl_rd.prep_taken = 1'b0;
  assign tpl_rd.prep_tls = 1'b0;
  assign tpl_rd.prep_id = '0;
  mz_axis_if #(
      .DataW(MacDataW),
      .UserW(1)
  ) mac_tx ();

  logic init_done;

  mz_txb dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_time),
      .job(job),
      .frame_done(frame_done),
      .tpl_rd(tpl_rd),
      .hbuf(hbuf),
      .ring_wr(ring_wr),
      .resend(resend),
      .mac_tx(mac_tx),
      .ks_fire(ks_fire),
      .ks_job(ks_job),
      .rec(rec),
      .tag(tag),
      .hs_tag(hs_tag)
  );

  // Bookkeeping
  int errors = 0;
  int frames_seen = 0;
  int frames_committed = 0;
  int frames_aborted = 0;
  int zero_gap_checks = 0;
  int fires_ahead = 0;
  int pass_seen = 0;
  int done_seen = 0;
  longint last_progress = 0;
  txb_job exp_q[$];
  txb_job done_q[$];
  txb_job tpl_wait_q[$];
  txb_job resend_wait_q[$];
  txb_bytes_t ring_exp[$];
  txb_bytes_t ring_got[$];
  int unsigned next_id = 0;
  int unsigned next_offset = 0;
  int ready_pct = 100;
  int pace_on = 0;
  int hbuf_gnt_pct = 80;
  int pace_credit = 0;

  function automatic void fail(string text);
    errors++;
    $error("txb: %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration and kill switch
  // ---------------------------------------------------------------------------

  initial begin
    cfg.ready = 1'b1;
    cfg.enable = 1'b1;
    cfg.kill_all = 1'b0;
    cfg.kill_sess = '0;
    cfg.kill_sess[KillSid] = 1'b1;
    cfg.tod_offset = '0;
    cfg.timer_tick = '0;
    cfg.rto_init = '0;
    cfg.rto_min = '0;
    cfg.rto_max = '0;
    cfg.retry_limit = '0;
    cfg.delack = '0;
    cfg.keepalive_idle = '0;
    cfg.keepalive_intvl = '0;
    cfg.keepalive_probes = '0;
    cfg.persist = '0;
    cfg.fire_wait_limit = 16'd2000;
    cfg.handback_drain_limit = '0;
    cfg.ts_shift = '0;
  end

  // ---------------------------------------------------------------------------
  // Template read model: info after a chosen delay, then data at line rate
  // ---------------------------------------------------------------------------

  txb_job tpl_active_q[$];
  int tpl_info_wait[$];
  bit tpl_info_sent[$];
  bit tpl_flushed[$];
  int tpl_beat = 0;

  initial begin
    tpl_rd.req_ready  = 1'b0;
    tpl_rd.info_valid = 1'b0;
    tpl_rd.data_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst && tpl_rd.req_valid && tpl_rd.req_ready) begin
      if (tpl_wait_q.size() == 0) begin
        fail("template request with no fire expected");
      end else begin
        automatic txb_job j = tpl_wait_q.pop_front();
        if (tpl_rd.req_tmpl != tmpl_t'(j.tmpl) || tpl_rd.req_sid != sid_t'(j.sid)) begin
          fail($sformatf(
               "template request tmpl=%0d sid=%0d, expected %s",
               tpl_rd.req_tmpl,
               tpl_rd.req_sid,
               j.describe()
               ));
        end
        tpl_active_q.push_back(j);
        tpl_info_wait.push_back(j.info_delay);
        tpl_info_sent.push_back(1'b0);
        tpl_flushed.push_back(1'b0);
      end
    end
    if (tpl_rd.info_valid) begin
      foreach (tpl_info_sent[i]) begin
        if (!tpl_info_sent[i]) begin
          tpl_info_sent[i] = 1'b1;
          break;
        end
      end
    end
    if (tpl_rd.data_valid && tpl_rd.data_ready) begin
      tpl_beat++;
      if (tpl_beat * 8 >= tpl_active_q[0].pay_len()) begin
        void'(tpl_active_q.pop_front());
        void'(tpl_info_wait.pop_front());
        void'(tpl_info_sent.pop_front());
        void'(tpl_flushed.pop_front());
        tpl_beat = 0;
      end
    end
    // A flush drops the rest of the oldest request once its info is out
    if (!rst && tpl_rd.data_flush) begin
      if (tpl_active_q.size() == 0) begin
        fail("template flush with no request outstanding");
      end else begin
        tpl_flushed[0] = 1'b1;
        tpl_beat = 0;
      end
    end
    while (tpl_active_q.size() > 0 && tpl_flushed[0] && tpl_info_sent[0]) begin
      void'(tpl_active_q.pop_front());
      void'(tpl_info_wait.pop_front());
      void'(tpl_info_sent.pop_front());
      void'(tpl_flushed.pop_front());
    end
  end

  always @(negedge clk) begin
    tpl_rd.req_ready  = ($urandom_range(99) < 90);
    tpl_rd.info_valid = 1'b0;
    foreach (tpl_info_sent[i]) begin
      if (!tpl_info_sent[i]) begin
        if (tpl_info_wait[i] <= 0) begin
          tpl_rd.info_valid = 1'b1;
          tpl_rd.info_len = TmplLenW'(tpl_active_q[i].pay_len());
          tpl_rd.info_sum = tpl_active_q[i].payload_sum();
          tpl_rd.info_ctr_mask = tpl_active_q[i].ctr_mask;
          tpl_rd.info_tod_bcd = tpl_active_q[i].tod_bcd;
        end else begin
          tpl_info_wait[i]--;
        end
        break;
      end
    end
    tpl_rd.data_valid = 1'b0;
    if (tpl_active_q.size() > 0 && tpl_info_sent[0] && !tpl_flushed[0]) begin
      automatic txb_job j = tpl_active_q[0];
      tpl_rd.data_valid = 1'b1;
      tpl_rd.data = '0;
      tpl_rd.keep = '0;
      for (int l = 0; l < 8; l++) begin
        if (tpl_beat * 8 + l < j.pay_len()) begin
          tpl_rd.data[8*l+:8] = j.payload[tpl_beat*8+l];
          tpl_rd.keep[l] = 1'b1;
        end
      end
      tpl_rd.last = ((tpl_beat + 1) * 8 >= j.pay_len());
    end
  end

  // ---------------------------------------------------------------------------
  // Host buffer model: random grants, fixed read latency
  // ---------------------------------------------------------------------------

  byte unsigned hbuf_mem[HbufBytes];
  logic [1:0] hbuf_pipe_valid;
  logic [11:0] hbuf_pipe_addr[2];

  initial begin
    hbuf.gnt = 1'b0;
    hbuf.rvalid = 1'b0;
    hbuf_pipe_valid = '0;
  end

  always @(posedge clk) begin
    hbuf_pipe_valid[1] <= hbuf_pipe_valid[0];
    hbuf_pipe_addr[1]  <= hbuf_pipe_addr[0];
    hbuf_pipe_valid[0] <= !rst && hbuf.req && hbuf.gnt;
    hbuf_pipe_addr[0]  <= hbuf.addr;
  end

  always @(negedge clk) begin
    hbuf.gnt = ($urandom_range(99) < hbuf_gnt_pct);
    hbuf.rvalid = hbuf_pipe_valid[1];
    for (int b = 0; b < 16; b++) begin
      hbuf.rdata[8*b+:8] = hbuf_mem[(int'(hbuf_pipe_addr[1])*16+b)%HbufBytes];
    end
  end

  // ---------------------------------------------------------------------------
  // Resend data model: data after a delay, optionally running dry
  // ---------------------------------------------------------------------------

  txb_job rs_cur = null;
  int rs_delay = 0;
  int rs_beat = 0;

  initial begin
    resend.data_valid = 1'b0;
    resend.dry = 1'b0;
    resend.rdy_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (resend.data_valid && resend.data_ready) begin
      rs_beat++;
    end
    if (resend.rd_done) begin
      rs_cur = null;
    end
    if (!rst && resend.rd_start) begin
      if (rs_cur != null) fail("resend read started while one is open");
      if (resend_wait_q.size() == 0) begin
        fail("resend read with no resend expected");
      end else begin
        rs_cur = resend_wait_q.pop_front();
        if (resend.rd_slot != 4'(rs_cur.rtx_slot)) begin
          fail($sformatf("resend slot %0d, expected %0d", resend.rd_slot, rs_cur.rtx_slot));
        end
        rs_delay = $urandom_range(12, 2);
        rs_beat  = 0;
      end
    end
  end

  always @(negedge clk) begin
    resend.data_valid = 1'b0;
    resend.dry = 1'b0;
    if (rs_cur != null) begin
      if (rs_delay > 0) begin
        rs_delay--;
      end else if (rs_cur.dry_after >= 0 && rs_beat >= rs_cur.dry_after) begin
        resend.dry = 1'b1;
      end else if (rs_beat * 8 < rs_cur.pay_len()) begin
        resend.data_valid = 1'b1;
        resend.data = '0;
        resend.keep = '0;
        for (int l = 0; l < 8; l++) begin
          if (rs_beat * 8 + l < rs_cur.pay_len()) begin
            resend.data[8*l+:8] = rs_cur.payload[rs_beat*8+l];
            resend.keep[l] = 1'b1;
          end
        end
        resend.last = ((rs_beat + 1) * 8 >= rs_cur.pay_len());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring writer model: bounded room that drains over time
  // ---------------------------------------------------------------------------

  int ring_cap = 65536;
  int ring_free = 65536;
  int ring_drain = 16;
  txb_bytes_t ring_cur;
  bit ring_open = 1'b0;
  int ring_len = 0;

  initial begin
    ring_wr.ready = 1'b1;
    ring_wr.room_bulk = '0;
    ring_wr.room_fire = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst && ring_wr.valid && ring_wr.ready) begin
      if (ring_wr.first) begin
        if (ring_open) fail("ring copy started inside another");
        ring_open = 1'b1;
        ring_cur.delete();
        ring_len = ring_wr.len;
        TxbJob_put_hdr(ring_cur, ring_wr.sid, ring_wr.seq, ring_wr.len);
      end
      if (!ring_open) fail("ring copy beat outside a segment");
      for (int l = 0; l < 8; l++) begin
        if (ring_wr.keep[l]) begin
          ring_cur.push_back(ring_wr.data[8*l+:8]);
          ring_free--;
        end
      end
      if (ring_free < 0) fail("ring room overrun");
      if (ring_wr.last) begin
        ring_got.push_back(ring_cur);
        ring_open = 1'b0;
      end
    end
    ring_free = (ring_free + ring_drain > ring_cap) ? ring_cap : ring_free + ring_drain;
  end

  always @(negedge clk) begin
    ring_wr.room_fire = (ring_free >= int'(MaxFirePayload));
    ring_wr.room_bulk = (ring_free > int'(MaxFirePayload)) ? 16'(ring_free - int'(MaxFirePayload))
                                                             : 16'd0;
    if (ring_free - int'(MaxFirePayload) > 65535) ring_wr.room_bulk = 16'hffff;
  end

  // Segment key for the ring comparison: sid, seq and len ahead of the bytes
  function automatic void TxbJob_put_hdr(ref txb_bytes_t data, input int unsigned sid,
                                         input int unsigned seq, input int unsigned len);
    data.push_back(8'(sid));
    for (int i = 3; i >= 0; i--) data.push_back(8'(seq >> (8 * i)));
    data.push_back(8'(len >> 8));
    data.push_back(8'(len));
  endfunction

  // ---------------------------------------------------------------------------
  // Verdicts for speculative fires
  // ---------------------------------------------------------------------------

  int verdict_wait[$];
  int unsigned verdict_id[$];
  bit verdict_ok_q[$];

  initial begin
    job.go_valid = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Sessions that stop at once
  // ---------------------------------------------------------------------------

  longint stop_cycle[CfgSessions];
  int drops_seen = 0;

  initial begin
    job.stop   = '0;
    job.follow = '0;
  end

  task automatic stop_session(int sid, bit on);
    @(negedge clk);
    job.stop[sid]   = on;
    stop_cycle[sid] = cyc;
    $display("[%0d] txb: session %0d %s", cyc, sid, on ? "stopped" : "running again");
  endtask

  // A dropped job reports an aborted frame without a beat, in job order
  task automatic check_drop();
    int at = -1;
    foreach (done_q[i]) begin
      if (at < 0 && done_q[i].id == int'(frame_done.id)) at = i;
    end
    if (at < 0) begin
      fail($sformatf("drop of job %0d, which is not waiting", frame_done.id));
      return;
    end
    if (frame_done.kind != done_q[at].kind || frame_done.sid != sid_t'(done_q[at].sid) ||
        frame_done.seq != done_q[at].seq || frame_done.pay_len != 16'(done_q[at].pay_len())) begin
      fail($sformatf(
           "%s: drop reported as kind=%s sid=%0d seq=%08x len=%0d",
           done_q[at].describe(),
           frame_done.kind.name(),
           frame_done.sid,
           frame_done.seq,
           frame_done.pay_len
           ));
    end
    foreach (exp_q[i]) begin
      if (exp_q[i] == done_q[at]) begin
        exp_q.delete(i);
        break;
      end
    end
    $display("[%0d] txb: %s dropped", cyc, done_q[at].describe());
    done_q.delete(at);
    drops_seen++;
    last_progress = cyc;
  endtask

  always @(negedge clk) begin
    job.go_valid = 1'b0;
    foreach (verdict_wait[i]) verdict_wait[i]--;
    if (verdict_wait.size() > 0 && verdict_wait[0] <= 0) begin
      job.go_valid = 1'b1;
      job.go_id = job_id_t'(verdict_id[0]);
      job.go_ok = verdict_ok_q[0];
      job.go_reason = verdict_ok_q[0] ? RSN_PEER_WINDOW : RSN_CWND;
      void'(verdict_wait.pop_front());
      void'(verdict_id.pop_front());
      void'(verdict_ok_q.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // MAC sink: random backpressure, frame and byte checks
  // ---------------------------------------------------------------------------

  txb_job wire_job = null;
  txb_bytes_t wire_exp;
  int wire_beat = 0;
  longint last_tlast_cycle = -10;
  ptp_t wire_first_time;

  initial begin
    mac_tx.tready = 1'b0;
  end

  always @(negedge clk) begin
    if (pace_on) mac_tx.tready = (pace_credit >= 37);
    else mac_tx.tready = ($urandom_range(99) < ready_pct);
  end

  function automatic bit expect_abort(txb_job j);
    if (j.kind == JOB_FIRE) begin
      return j.killed || (j.spec_header && (!j.give_verdict || !j.verdict_ok));
    end
    return (j.kind == JOB_RESEND) && (j.dry_after >= 0);
  endfunction

  // A fire may go ahead of the host segment or raw frame of another session
  // taken just before it
  function automatic bit may_pass(txb_job first, txb_job second);
    return (first.kind == JOB_HOST_SEG || first.kind == JOB_RAW) && second.kind == JOB_FIRE &&
        (first.kind == JOB_RAW || first.sid != second.sid);
  endfunction

  function automatic bit first_beat_is(txb_job j);
    txb_bytes_t bytes = j.frame();
    for (int l = 0; l < 8; l++) begin
      if (l < bytes.size() && mac_tx.tdata[8*l+:8] !== bytes[l]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst && mac_tx.tvalid && wire_job == null) begin
      if (exp_q.size() == 0) begin
        fail("frame on the wire with no job accepted");
      end else begin
        if (exp_q.size() > 1 && may_pass(
                exp_q[0], exp_q[1]
            ) && !first_beat_is(
                exp_q[0]
            ) && first_beat_is(
                exp_q[1]
            )) begin
          wire_job = exp_q[1];
          exp_q.delete(1);
          fires_ahead++;
        end else begin
          wire_job = exp_q.pop_front();
        end
        wire_exp  = wire_job.frame();
        wire_beat = 0;
        if (job.stop[wire_job.sid] && wire_job.kind != JOB_RAW && cyc - stop_cycle[wire_job.sid] > 3)
        begin
          fail($sformatf(
               "%s: started %0d cycles after its session stopped",
               wire_job.describe(),
               cyc - stop_cycle[wire_job.sid]
               ));
        end
        wire_job.beat0_valid_cycle = cyc;
        if (wire_job.kind == JOB_CTRL && wire_job.accept_cycle <= last_tlast_cycle - 3) begin
          zero_gap_checks++;
          if (cyc != last_tlast_cycle + 1) begin
            fail($sformatf(
                 "gap before %s: beat 0 at cycle %0d, last beat at %0d",
                 wire_job.describe(),
                 cyc,
                 last_tlast_cycle
                 ));
          end
        end
      end
    end
    if (!rst && mac_tx.tvalid && mac_tx.tready && wire_job != null) begin
      automatic txb_job j = wire_job;
      automatic bit aborting = mac_tx.tlast && mac_tx.tuser[0];
      logic [7:0] keep_exp;
      if (wire_beat == 0) wire_first_time = ptp_time;

      // Bytes in the kept lanes
      for (int l = 0; l < 8; l++) begin
        automatic int offset = wire_beat * 8 + l;
        if (mac_tx.tkeep[l]) begin
          if (offset >= wire_exp.size()) begin
            fail($sformatf("%s: byte %0d past the frame end", j.describe(), offset));
          end else if (mac_tx.tdata[8*l+:8] !== wire_exp[offset]) begin
            fail($sformatf(
                 "%s: byte %0d is %02x, expected %02x",
                 j.describe(),
                 offset,
                 mac_tx.tdata[8*l+:8],
                 wire_exp[offset]
                 ));
          end else if (aborting && j.is_fire() && offset >= int'(j.hdr_len())) begin
            fail($sformatf("%s: payload byte %0d in an abort beat", j.describe(), offset));
          end
        end
      end

      // Keep and last of a whole frame
      if (!aborting) begin
        automatic int left = wire_exp.size() - wire_beat * 8;
        keep_exp = (left >= 8) ? 8'hff : 8'((1 << left) - 1);
        if (mac_tx.tkeep !== keep_exp) begin
          fail($sformatf(
               "%s: beat %0d tkeep %02x, expected %02x",
               j.describe(),
               wire_beat,
               mac_tx.tkeep,
               keep_exp
               ));
        end
        if (mac_tx.tlast !== (left <= 8)) begin
          fail($sformatf(
               "%s: beat %0d tlast %0b with %0d bytes left",
               j.describe(),
               wire_beat,
               mac_tx.tlast,
               left
               ));
        end
        if (mac_tx.tuser[0]) fail($sformatf("%s: abort flag without tlast", j.describe()));
      end

      // Checksum beat passed
      if (wire_beat == CsumBeat && !aborting &&
          (j.kind == JOB_FIRE || j.kind == JOB_HOST_SEG || j.kind == JOB_CTRL)) begin
        pass_seen++;
        if (!frame_done.pass_valid || frame_done.pass_id != job_id_t'(j.id)) begin
          fail($sformatf("%s: no checksum pass at beat 6", j.describe()));
        end
      end else if (frame_done.pass_valid) begin
        fail($sformatf("%s: checksum pass at beat %0d", j.describe(), wire_beat));
      end

      if (mac_tx.tlast) begin
        frames_seen++;
        last_progress = cyc;
        last_tlast_cycle = cyc;
        j.last_beat_cycle = cyc;
        if (aborting) frames_aborted++;
        else frames_committed++;
        if (aborting != expect_abort(j)) begin
          fail($sformatf("%s: aborted=%0b, expected %0b", j.describe(), aborting, expect_abort(j)));
        end else if (aborting && j.kind == JOB_FIRE) begin
          automatic bit ends_early = j.killed || (j.spec_header && j.give_verdict && !j.verdict_ok);
          if (wire_beat > CsumBeat || (!ends_early && wire_beat != CsumBeat)) begin
            fail($sformatf("%s: fire aborted at beat %0d", j.describe(), wire_beat));
          end
        end else if (aborting) begin
          automatic int want = int'(j.hdr_len()) / 8 + j.dry_after;
          if (wire_beat != want) begin
            fail($sformatf(
                 "%s: resend aborted at beat %0d, expected %0d", j.describe(), wire_beat, want));
          end
        end
        check_result(j, !aborting);
        if (!aborting && (j.kind == JOB_FIRE || j.kind == JOB_HOST_SEG) && j.pay_len() > 0) begin
          automatic txb_bytes_t seg;
          TxbJob_put_hdr(seg, j.sid, j.seq, j.pay_len());
          ring_exp.push_back({seg, j.payload});
        end
        if (frames_seen % 50 == 0) begin
          $display("[%0d] txb: %0d frames, %0d committed, %0d aborted", cyc, frames_seen,
                   frames_committed, frames_aborted);
        end
        wire_job = null;
      end else begin
        wire_beat++;
      end
    end
  end

  // Frame results come only with a last beat, or as the drop of a stopped session's job
  always @(posedge clk) begin
    if (!rst && frame_done.valid && !(mac_tx.tvalid && mac_tx.tready && mac_tx.tlast)) begin
      if (frame_done.kind != JOB_RAW && job.stop[frame_done.sid] && !frame_done.committed) begin
        check_drop();
      end else begin
        fail("frame result away from a last beat");
      end
    end
  end

  task automatic check_result(txb_job j, bit whole);
    done_seen++;
    if (!frame_done.valid) begin
      fail($sformatf("%s: no frame result at the last beat", j.describe()));
      return;
    end
    if (done_q.size() > 1 && done_q[1] == j && may_pass(done_q[0], j)) begin
      done_q.delete(1);
    end else if (done_q.size() == 0 || done_q[0] != j) begin
      fail($sformatf("%s: frame result out of order", j.describe()));
      return;
    end else begin
      void'(done_q.pop_front());
    end
    if (frame_done.id != job_id_t'(j.id) || frame_done.kind != j.kind ||
        frame_done.sid != sid_t'(j.sid) || frame_done.committed != whole ||
        frame_done.seq != j.seq || frame_done.pay_len != 16'(j.pay_len())) begin
      fail($sformatf(
           "%s: result id=%0d kind=%s sid=%0d committed=%0b seq=%08x len=%0d",
           j.describe(),
           frame_done.id,
           frame_done.kind.name(),
           frame_done.sid,
           frame_done.committed,
           frame_done.seq,
           frame_done.pay_len
           ));
    end
    if (whole) begin
      bit [ 1:0] mask_exp = j.is_fire() ? j.ctr_mask : 2'b00;
      bit [47:0] tod_exp = j.is_fire() ? j.tod_bcd : 48'h0;
      if (frame_done.pay_sum != j.payload_sum()) begin
        fail($sformatf(
             "%s: result pay_sum %04x, expected %04x",
             j.describe(),
             frame_done.pay_sum,
             j.payload_sum()
             ));
      end
      if (frame_done.ctr_mask != mask_exp || frame_done.tod_bcd != tod_exp) begin
        fail($sformatf("%s: result ctr_mask or tod_bcd wrong", j.describe()));
      end
      if (frame_done.time_first_beat != wire_first_time) begin
        fail($sformatf(
             "%s: time_first_beat %0h, expected %0h",
             j.describe(),
             frame_done.time_first_beat,
             wire_first_time
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------

  task automatic drive(txb_job j);
    @(negedge clk);
    j.id = next_id;
    next_id = (next_id + 1) % (2 ** JobIdW);
    job.valid = 1'b1;
    job.id = job_id_t'(j.id);
    job.kind = j.kind;
    job.sid = sid_t'(j.sid);
    job.mode = j.mode;
    job.dst_mac = j.dst_mac;
    job.src_mac = j.src_mac;
    job.vlan_en = j.vlan_en;
    job.vlan_tci = j.vlan_tci;
    job.src_ip = j.src_ip;
    job.dst_ip = j.dst_ip;
    job.ip_ttl = j.ip_ttl;
    job.ip_tos = j.ip_tos;
    job.ip_id = j.alt_valid ? j.primary_ip_id : j.ip_id;
    job.alt_valid = j.alt_valid;
    job.alt_lead_id = job_id_t'(j.alt_lead_id);
    job.alt_seq = j.alt_seq;
    job.alt_ip_id = j.alt_ip_id;
    job.alt_rec_seq = '0;
    job.prep_alt_id = '0;
    job.prep_alt_round = '0;
    job.src_port = j.src_port;
    job.dst_port = j.dst_port;
    job.seq = j.alt_valid ? j.primary_seq : j.seq;
    job.ack = j.ack;
    job.tcp_flags = j.tcp_flags;
    job.wnd = j.wnd;
    job.ts_en = j.ts_en;
    job.tsval = j.tsval;
    job.tsecr = j.tsecr;
    job.pay_len = 16'(j.pay_len());
    job.spec = j.spec_header ? SPEC_HEADER : SPEC_NONE;
    job.trg = '0;
    job.tmpl = tmpl_t'(j.tmpl);
    job.prep_id = '0;
    job.prep_round = '0;
    job.rec_seq = j.rec_seq;
    job.age = '0;
    job.desc_wait = 1'b0;
    job.hbuf_offset = 16'(j.hbuf_offset);
    job.rtx_slot = 4'(j.rtx_slot);
    job.pay_sum = j.payload_sum();
    job.rec_off = RecBytesW'(j.rec_off);
    job.rec_len = RecBytesW'(j.rec_len);
    if (j.kind == JOB_FIRE) tpl_wait_q.push_back(j);
    if (j.kind == JOB_RESEND) resend_wait_q.push_back(j);
    exp_q.push_back(j);
    done_q.push_back(j);
    @(posedge clk);
    while (!job.ready) @(posedge clk);
    j.accept_cycle = cyc;
    if (j.kind == JOB_FIRE && j.spec_header && j.give_verdict) begin
      verdict_wait.push_back(j.verdict_delay + 1);
      verdict_id.push_back(j.id);
      verdict_ok_q.push_back(j.verdict_ok);
    end
  endtask

  task automatic idle(int cycles);
    @(negedge clk);
    job.valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_drained();
    int guard = 0;
    idle(1);
    while ((exp_q.size() != 0 || wire_job != null || done_q.size() != 0) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 5000) fail("frames still pending after 5000 cycles");
  endtask

  // ---------------------------------------------------------------------------
  // Job generation
  // ---------------------------------------------------------------------------

  function automatic void random_bytes(ref txb_bytes_t data, input int count);
    data.delete();
    for (int i = 0; i < count; i++) data.push_back(8'($urandom));
  endfunction

  function automatic txb_job new_job(job_kind_e kind, int len, bit vlan, bit ts);
    txb_job j = new();
    j.kind = kind;
    j.sid = $urandom_range(KillSid - 1);
    j.vlan_en = vlan;
    j.vlan_tci = 16'($urandom);
    j.dst_mac = {16'($urandom), 32'($urandom)};
    j.src_mac = {16'($urandom), 32'($urandom)};
    j.src_ip = $urandom;
    j.dst_ip = $urandom;
    j.ip_ttl = 8'($urandom);
    j.ip_tos = 8'($urandom);
    j.ip_id = 16'($urandom);
    j.src_port = 16'($urandom);
    j.dst_port = 16'($urandom);
    j.seq = $urandom;
    j.ack = $urandom;
    j.tcp_flags = (kind == JOB_CTRL) ? 8'h10 : 8'h18;
    j.wnd = 16'($urandom);
    j.ts_en = ts;
    j.tsval = $urandom;
    j.tsecr = $urandom;
    j.tmpl = $urandom_range(511);
    j.rtx_slot = $urandom_range(15);
    j.spec_header = 1'b1;
    j.give_verdict = 1'b1;
    j.verdict_ok = 1'b1;
    j.verdict_delay = $urandom_range(3);
    j.info_delay = $urandom_range(3);
    j.ctr_mask = 2'($urandom);
    j.tod_bcd = {16'($urandom), 32'($urandom)};
    if (kind != JOB_CTRL) random_bytes(j.payload, len);
    if (kind == JOB_HOST_SEG || kind == JOB_RAW) begin
      j.hbuf_offset = next_offset;
      foreach (j.payload[i]) hbuf_mem[(next_offset+i)%HbufBytes] = j.payload[i];
      next_offset = (next_offset + len + $urandom_range(40)) % HbufBytes;
    end
    return j;
  endfunction

  function automatic txb_job random_job();
    int pick = $urandom_range(99);
    bit vlan = ($urandom_range(99) < 30);
    bit ts = ($urandom_range(99) < 50);
    txb_job j;
    if (pick < 35) begin
      j = new_job(JOB_FIRE, $urandom_range(MaxTmplBytes, 1), vlan, ts);
      j.spec_header = ($urandom_range(99) < 70);
      j.verdict_ok = ($urandom_range(99) < 85);
      if ($urandom_range(99) < 8) j.sid = KillSid;
      j.killed = (j.sid == KillSid);
    end else if (pick < 55) begin
      j = new_job(
          JOB_HOST_SEG,
          ($urandom_range(
              99
          ) < 50) ? $urandom_range(
              128, 1
          ) : $urandom_range(
              1460, 1
          ),
          vlan,
          ts
      );
    end else if (pick < 70) begin
      j = new_job(JOB_RESEND, $urandom_range(1460, 1), vlan, ts);
      if ($urandom_range(99) < 15) j.dry_after = $urandom_range((j.pay_len() + 7) / 8 - 1);
    end else if (pick < 90) begin
      j = new_job(JOB_CTRL, 0, vlan, ts);
    end else begin
      j = new_job(JOB_RAW, $urandom_range(1514, 14), vlan, ts);
    end
    return j;
  endfunction

  `include "txb_tls.svh"

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  longint watchdog_last = 0;

  always @(posedge clk) begin
    if (cyc - last_progress > WatchdogCycles) begin
      $error("txb: watchdog, no frame for %0d cycles", WatchdogCycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    txb_job j;
    int jobs;
    int fig_cycles;
    string tls_path;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 300;
    $display("txb: %0d random jobs", jobs);
    job.valid = 1'b0;

    // Reset, then wait for init_done
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    while (!init_done) @(posedge clk);
    last_progress = cyc;
    $display("[%0d] txb: out of reset", cyc);

    // Latency from job to beat 0 on an idle port
    j = new_job(JOB_FIRE, 120, 1'b0, 1'b0);
    drive(j);
    wait_drained();
    fig_cycles = int'(j.beat0_valid_cycle - j.accept_cycle);
    $display("FIGURE txb_job_to_beat0_cycles %0d cycles limit 6", fig_cycles);
    if (fig_cycles > 6) fail("job to beat 0 over the limit");
    j = new_job(JOB_CTRL, 0, 1'b1, 1'b1);
    drive(j);
    wait_drained();
    $display("[%0d] txb: control frame job to beat 0 in %0d cycles", cyc,
             j.beat0_valid_cycle - j.accept_cycle);

    // TLS host records from the vector file, or the plain frame sequence
    if ($value$plusargs("tls_vectors=%s", tls_path)) begin
      run_tls_vectors(tls_path);
    end else begin
      // Aborts at the checksum beat, with and without the tag
      $display("[%0d] txb: directed aborts", cyc);
      for (int vlan = 0; vlan < 2; vlan++) begin
        for (int ts = 0; ts < 2; ts++) begin
          j = new_job(JOB_FIRE, 100, vlan[0], ts[0]);
          j.verdict_ok = 1'b0;
          j.verdict_delay = 3;
          drive(j);
          wait_drained();
          j = new_job(JOB_FIRE, 64, vlan[0], ts[0]);
          j.sid = KillSid;
          j.killed = 1'b1;
          drive(j);
          wait_drained();
          j = new_job(JOB_FIRE, 3, vlan[0], ts[0]);
          j.spec_header = 1'b0;
          j.sid = KillSid;
          j.killed = 1'b1;
          drive(j);
          wait_drained();
          j = new_job(JOB_RESEND, 200, vlan[0], ts[0]);
          j.dry_after = 2 * vlan + ts;
          drive(j);
          wait_drained();
          if ($test$plusargs("late_verdict")) begin
            j = new_job(JOB_FIRE, 40, vlan[0], ts[0]);
            j.give_verdict = 1'b0;
            drive(j);
            wait_drained();
          end
        end
      end

      // Second variants behind a speculative fire, lead aborted or whole
      $display("[%0d] txb: second variants", cyc);
      for (int outcome = 0; outcome < 2; outcome++) begin
        for (int follower = 0; follower < 2; follower++) begin
          txb_job lead = new_job(JOB_FIRE, 60, 1'b0, 1'b1);
          bit lead_aborts = (outcome == 0);
          lead.verdict_ok = !lead_aborts;
          lead.verdict_delay = 3;
          j = new_job((follower == 0) ? JOB_CTRL : JOB_FIRE, 48, 1'b1, 1'b0);
          j.alt_valid = 1'b1;
          j.primary_seq = $urandom;
          j.alt_seq = $urandom;
          j.primary_ip_id = 16'($urandom);
          j.alt_ip_id = 16'($urandom);
          j.seq = lead_aborts ? j.alt_seq : j.primary_seq;
          j.ip_id = lead_aborts ? j.alt_ip_id : j.primary_ip_id;
          drive(lead);
          j.alt_lead_id = lead.id;
          drive(j);
          wait_drained();
          $display("[%0d] txb: %s behind a %s lead starts %0d cycles after its last beat", cyc,
                   j.kind.name(), lead_aborts ? "aborted" : "whole",
                   j.beat0_valid_cycle - lead.last_beat_cycle);
          if (lead_aborts && j.beat0_valid_cycle - lead.last_beat_cycle > 3) begin
            fail("second variant more than 3 cycles after the aborted lead");
          end
        end
      end

      // Back-to-back frames with the port always ready
      $display("[%0d] txb: back-to-back frames", cyc);
      ready_pct = 100;
      for (int i = 0; i < 40; i++) begin
        if (i % 3 == 2) j = new_job(JOB_FIRE, $urandom_range(80, 1), i[0], i[1]);
        else j = new_job(JOB_CTRL, 0, i[0], i[2]);
        drive(j);
      end
      wait_drained();

      // Random traffic with backpressure
      $display("[%0d] txb: random traffic", cyc);
      for (int i = 0; i < jobs; i++) begin
        if (i % 50 == 0) ready_pct = $urandom_range(100, 50);
        drive(random_job());
        if ($urandom_range(99) < 20) idle($urandom_range(8));
      end
      wait_drained();

      // Little ring room: frames wait for room and never overrun it
      $display("[%0d] txb: tight ring room", cyc);
      ring_cap   = 1600;
      ring_drain = 2;
      ring_free  = (ring_free > ring_cap) ? ring_cap : ring_free;
      ready_pct  = 100;
      for (int i = 0; i < 30; i++) begin
        if (i % 2 == 0) j = new_job(JOB_FIRE, $urandom_range(MaxTmplBytes, 1), 1'b0, 1'b1);
        else j = new_job(JOB_HOST_SEG, $urandom_range(1200, 1), 1'b1, 1'b0);
        drive(j);
      end
      wait_drained();

      // Stop at once: the frame on the wire finishes, the stopped session's jobs
      // that have not started are dropped, and its next job after the stop is
      // sent from a clean staging buffer
      $display("[%0d] txb: stop at once with jobs waiting", cyc);
      ring_cap  = 65536;
      ring_free = 65536;
      begin
        txb_job on_wire = new_job(JOB_HOST_SEG, 1000, 1'b0, 1'b0);
        txb_job waiting[4];
        txb_job after = new_job(JOB_HOST_SEG, 300, 1'b0, 1'b1);
        int guard = 0;
        waiting[0]  = new_job(JOB_HOST_SEG, 700, 1'b0, 1'b1);
        waiting[1]  = new_job(JOB_CTRL, 0, 1'b1, 1'b0);
        waiting[2]  = new_job(JOB_FIRE, 90, 1'b0, 1'b0);
        waiting[3]  = new_job(JOB_HOST_SEG, 1460, 1'b1, 1'b1);
        on_wire.sid = 1;
        foreach (waiting[i]) waiting[i].sid = 3;
        after.sid = 3;
        ready_pct = 0;
        drive(on_wire);
        drive(waiting[0]);
        idle(200);
        stop_session(3, 1'b1);
        fork
          begin
            for (int i = 1; i < 4; i++) drive(waiting[i]);
            idle(1);
          end
        join_none
        repeat (20) @(posedge clk);
        ready_pct = 100;
        while (drops_seen < 4 && guard < 5000) begin
          @(posedge clk);
          guard++;
        end
        wait fork;
        wait_drained();
        if (drops_seen != 4) fail($sformatf("%0d jobs dropped, expected 4", drops_seen));
        if (on_wire.last_beat_cycle < 0) fail("the frame on the wire did not finish");
        stop_session(3, 1'b0);
        drive(after);
        wait_drained();
      end

      // Drop the stopped head in the cycle a fire of another session is taken
      // into the slot that the drop before it freed, then take one more job
      $display("[%0d] txb: drop beside a fire taken into the freed slot", cyc);
      for (int round = 0; round < 8; round++) begin
        txb_job segments[2];
        txb_job fire;
        txb_job next;
        int drops_before;
        bit stop_first;
        fire = new_job(JOB_FIRE, 40, 1'b0, 1'b0);
        next = new_job(JOB_CTRL, 0, 1'b0, 1'b0);
        drops_before = drops_seen;
        stop_first = round[0];
        foreach (segments[i]) begin
          segments[i] = new_job(JOB_HOST_SEG, 100 + 300 * (round / 2), 1'b0, 1'b0);
          segments[i].sid = 3;
        end
        fire.sid = 5;
        fire.spec_header = 1'b0;
        next.sid = 5;
        ready_pct = 100;
        if (stop_first) stop_session(3, 1'b1);
        drive(segments[0]);
        drive(segments[1]);
        if (!stop_first) stop_session(3, 1'b1);
        drive(fire);
        idle(40);
        drive(next);
        wait_drained();
        if (drops_seen != drops_before + 2) begin
          fail($sformatf(
               "%0d segments dropped beside the fire, expected 2", drops_seen - drops_before));
        end
        if (next.beat0_valid_cycle < 0) fail("the job after the fire did not start");
        stop_session(3, 1'b0);
      end
    end
    repeat (100) @(posedge clk);

    // Ring copies against the committed frames
    if (ring_got.size() != ring_exp.size()) begin
      fail($sformatf("%0d ring copies, expected %0d", ring_got.size(), ring_exp.size()));
    end else begin
      foreach (ring_exp[i]) begin
        if (ring_got[i] != ring_exp[i]) begin
          fail($sformatf(
               "ring copy %0d differs: %0d bytes, expected %0d",
               i,
               ring_got[i].size(),
               ring_exp[i].size()
               ));
          for (int b = 0; b < ring_exp[i].size() && b < ring_got[i].size(); b++) begin
            if (ring_got[i][b] != ring_exp[i][b]) begin
              $display("txb: ring copy %0d first differs at byte %0d: %02x, expected %02x", i, b,
                       ring_got[i][b], ring_exp[i][b]);
              break;
            end
          end
        end
      end
    end
    if (tls_path == "" && zero_gap_checks == 0) fail("no zero-gap start was checked");
    if (done_seen != frames_seen) fail("frame results and frames differ in number");

    $display("txb: %0d frames (%0d committed, %0d aborted), %0d ring copies, %0d zero-gap checks",
             frames_seen, frames_committed, frames_aborted, ring_got.size(), zero_gap_checks);
    $display("txb: %0d fires went ahead of a host segment or raw frame", fires_ahead);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
