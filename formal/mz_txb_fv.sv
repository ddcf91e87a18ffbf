// Frame builder proof harness

module mz_txb_fv
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input ptp_t ptp_time,

    // Session table side
    input logic job_valid,
    input job_id_t job_id,
    input logic [2:0] job_kind,
    input sid_t job_sid,
    input logic job_vlan_en,
    input logic job_ts_en,
    input logic [15:0] job_pay_len,
    input logic job_spec,
    input logic [HbufAddrW-1:0] job_hbuf_offset,
    input logic [3:0] job_rtx_slot,
    input logic [15:0] job_pay_sum,
    input logic job_alt_valid,
    input job_id_t job_alt_lead_id,
    input logic go_valid,
    input job_id_t go_id,
    input logic go_ok,
    input logic kill_all,
    input logic [CfgSessions-1:0] kill_sess,
    input logic [CfgSessions-1:0] job_stop,

    // Template store
    input logic tpl_req_ready,

    // Host buffer
    input logic hbuf_gnt,

    // Ring manager
    input logic resend_data_valid,
    input logic resend_dry,
    input logic ring_drain,
    input logic ring_head_drain,
    input logic [9:0] ring_start_level,
    input logic [4:0] ring_start_heads,

    // MAC
    input logic mac_tready,

    // CTRL.enable
    input logic ctrl_enable,

    // FIRE_WAIT_LIMIT and the wait a fire brings with it, small in the queue proof
    input logic [3:0] wait_limit,
    input logic [3:0] job_wait,

    // TLS fires, preparations and tags
    input logic [CfgSessions-1:0] sess_tls,
    input logic [7:0] job_rec,
    input logic [7:0] job_alt_rec,
    input prep_id_t job_prep_id,
    input prep_id_t job_prep_alt_id,
    input logic prep_taken,
    input prep_id_t prep_taken_id,

    // Keystream buffer, with one watched block of one record
    input sid_t watch_sid,
    input logic [7:0] watch_rec,
    input mz_aes_pkg::ks_block_t watch_block,
    input logic watch_slot_next
);
  localparam int unsigned InfoLatency = 6;
  localparam int unsigned TplDepth = 2;
  localparam int unsigned RingBeats = 512;
  localparam int unsigned RingHeads = 16;
  localparam int unsigned FireReserveBeats = (MaxFirePayload + 7) / 8 + 1;
  localparam int unsigned MarginBeats = 2;
  localparam int unsigned LevelW = 10;
  localparam int unsigned BeatsW = 6;

  // Reset in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst);
    end
  end

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_job_if job ();
  mz_frame_done_if frame_done ();
  mz_tpl_rd_if tpl_rd ();
  mz_hbuf_rd_if hbuf ();
  mz_ring_wr_if ring_wr ();
  mz_resend_if resend ();
  mz_axis_if #(
      .DataW(MacDataW),
      .UserW(1)
  ) mac_tx ();
  mz_ks_rd_if ks_fire ();
  mz_ks_job_if ks_job ();
  mz_rec_if rec ();
  mz_tag_if tag ();
  mz_hs_tag_if hs_tag ();

  logic init_done;
  ptp_t ptp_in;
  logic vlan_in;
  logic ts_in;
`ifdef MZ_FV_NONCE
  prep_round_t prep_round[PrepIds];

  // Headers of one layout and a constant clock keep the header checksums
  // and timestamps, which share the port lanes with the record, small
  assign ptp_in  = '0;
  assign vlan_in = 1'b0;
  assign ts_in   = 1'b0;
`elsif MZ_FV_QUEUE
  // Headers of one layout and a constant clock: the queue sees only the
  // frame lengths, and the checksum logic is kept small
  assign ptp_in  = '0;
  assign vlan_in = 1'b0;
  assign ts_in   = 1'b0;
`else
  assign ptp_in  = ptp_time;
  assign vlan_in = job_vlan_en;
  assign ts_in   = job_ts_en;
`endif

  mz_txb u_txb (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .ptp_time(ptp_in),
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

`ifndef MZ_FV_NONCE
  // Cipher and GHASH sources stay idle: every session is plain TCP here
  always_comb begin
    ks_fire.gnt = 1'b0;
    ks_fire.rsp = 1'b0;
    ks_fire.data = '0;
    tag.valid = 1'b0;
    tag.id = '0;
    tag.alt = 1'b0;
    tag.gcm_tag = '0;
    tag.tcp_sum = '0;
    tag.stale = 1'b0;
  end
`endif

  // Slot status, host records and the host GHASH stay idle
  always_comb begin
    ks_fire.clear = 1'b0;
    ks_fire.clear_sid = '0;
    ks_fire.clear_slot = 1'b0;
    ks_fire.built = 1'b0;
    ks_fire.built_sid = '0;
    ks_fire.built_slot = 1'b0;
    ks_fire.built_rec = '0;
    ks_job.ready = 1'b0;
    ks_job.data_valid = 1'b0;
    ks_job.data = '0;
    ks_job.data_last = 1'b0;
    hs_tag.ready = 1'b0;
    hs_tag.tag_valid = 1'b0;
    hs_tag.tag_sid = '0;
    hs_tag.tag = '0;
  end

  // Registers
  always_comb begin
    cfg.ready = 1'b1;
`ifdef MZ_FV_QUEUE
    cfg.enable = ctrl_enable;
`else
    cfg.enable = 1'b1;
`endif
`ifdef MZ_FV_NONCE
    cfg.kill_all  = 1'b0;
    cfg.kill_sess = '0;
`else
    cfg.kill_all  = kill_all;
    cfg.kill_sess = kill_sess;
`endif
    cfg.tod_offset = '0;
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
`ifdef MZ_FV_QUEUE
    cfg.fire_wait_limit = 16'(wait_limit);
`else
    // No fire waits long enough to be late within the proof depth
    cfg.fire_wait_limit = '1;
`endif
    cfg.handback_drain_limit = '0;
    cfg.ts_shift = '0;
  end

  // Jobs: any kind, plain sessions, lengths as the session table issues them
  always_comb begin
    job.valid = job_valid;
    job.id = job_id;
    job.kind = job_kind_e'(job_kind);
    job.sid = job_sid;
`ifdef MZ_FV_NONCE
    job.mode = sess_tls[$clog2(CfgSessions)'(job_sid)] ? MODE_AES128 : MODE_TCP;
`else
    job.mode = MODE_TCP;
`endif
    job.dst_mac = '0;
    job.src_mac = '0;
    job.vlan_en = vlan_in;
    job.vlan_tci = '0;
    job.src_ip = '0;
    job.dst_ip = '0;
    job.ip_ttl = '0;
    job.ip_tos = '0;
    job.ip_id = '0;
    job.src_port = '0;
    job.dst_port = '0;
    job.seq = '0;
    job.ack = '0;
    job.tcp_flags = '0;
    job.wnd = '0;
    job.ts_en = ts_in;
    job.tsval = '0;
    job.tsecr = '0;
    job.pay_len = job_pay_len;
    job.spec = spec_e'(job_spec);
    job.trg = '0;
    job.tmpl = '0;
`ifdef MZ_FV_NONCE
    job.prep_id = job_prep_id;
    job.prep_round = prep_round[job_prep_id];
    job.rec_seq = RecW'(job_rec);
`else
    job.prep_id = '0;
    job.prep_round = '0;
    job.rec_seq = '0;
`endif
`ifdef MZ_FV_QUEUE
    job.age = 16'(job_wait);
`else
    job.age = '0;
`endif
    job.desc_wait = 1'b0;
    job.hbuf_offset = job_hbuf_offset;
    job.rtx_slot = job_rtx_slot;
    job.pay_sum = job_pay_sum;
    job.alt_valid = job_alt_valid;
    job.alt_lead_id = job_alt_lead_id;
    job.alt_seq = '0;
    job.alt_ip_id = '0;
`ifdef MZ_FV_NONCE
    job.alt_rec_seq = RecW'(job_alt_rec);
    job.prep_alt_id = job_prep_alt_id;
    job.prep_alt_round = prep_round[job_prep_alt_id];
`else
    job.alt_rec_seq = '0;
    job.prep_alt_id = '0;
    job.prep_alt_round = '0;
`endif
    job.go_valid = go_valid;
    job.go_id = go_id;
    job.go_ok = go_ok;
    job.go_reason = RSN_PEER_WINDOW;
    job.follow = '0;
  end

  always_comb begin
    if (job_valid) begin
      assume (job_kind <= 3'(JOB_RAW));
`ifdef MZ_FV_CTRL_RESEND
      assume (job_kind == 3'(JOB_CTRL) || job_kind == 3'(JOB_RESEND));
`endif
`ifdef MZ_FV_NONCE
      assume (job_kind == 3'(JOB_FIRE));
`endif
      unique case (job_kind)
        3'(JOB_FIRE):
        if (job.mode != MODE_TCP) begin
          assume (job_pay_len >= 16'(1 + TlsOverhead) &&
                  job_pay_len <= 16'(MaxTmplBytes + TlsOverhead));
        end else begin
          assume (job_pay_len >= 16'd1 && job_pay_len <= 16'(MaxTmplBytes));
        end
        3'(JOB_RESEND): assume (job_pay_len >= 16'd1 && job_pay_len <= 16'd1460);
        3'(JOB_CTRL): assume (job_pay_len == '0);
        3'(JOB_HOST_SEG): assume (job_pay_len >= 16'd1 && job_pay_len <= 16'd1460);
        default: assume (job_pay_len >= 16'd14 && job_pay_len <= 16'd1518);
      endcase
    end
  end

`ifndef MZ_FV_NONCE
  // Stops: a session stays stopped until its handback, which waits for every
  // job of the session taken so far to end on the frame result port. Raw
  // frames belong to no session.
  localparam int unsigned OwedW = 3;

  logic [CfgSessions-1:0] stop_prev;
  logic [CfgSessions-1:0][OwedW-1:0] jobs_owed;

  assign job.stop = job_stop;

  always_ff @(posedge clk) begin
    if (rst) begin
      stop_prev <= '0;
      jobs_owed <= '0;
    end else begin
      stop_prev <= job_stop;
      for (int s = 0; s < CfgSessions; s++) begin
        jobs_owed[s] <= jobs_owed[s] +
            OwedW'(job.valid && job.ready && job.kind != JOB_RAW && job.sid == sid_t'(s)) -
            OwedW'(frame_done.valid && frame_done.kind != JOB_RAW && frame_done.sid == sid_t'(s));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (!rst && stop_prev[s] && !job_stop[s]) begin
        assume (jobs_owed[s] == '0);
      end
    end
  end
`endif

  // Template store: info a fixed time after each request, and payloads in
  // request order, each valid from the cycle after its info and back to back
  localparam int unsigned DataAge = InfoLatency + 1;

  logic tpl_accept;
  logic tpl_take;
  logic tpl_take_last;
  logic tpl_drop;
  logic [InfoLatency-1:0] info_pipe;
  logic [1:0] tpl_count;
  logic [TplDepth-1:0][BeatsW-1:0] tpl_left;
  logic [TplDepth-1:0][2:0] tpl_age;
  logic [BeatsW-1:0] req_beats;

  assign tpl_accept = tpl_rd.req_valid && tpl_rd.req_ready;
  assign tpl_take = tpl_rd.data_valid && tpl_rd.data_ready;
  assign tpl_take_last = tpl_take && tpl_rd.last;
  assign tpl_drop = tpl_rd.data_flush && (tpl_count != '0);
  assign req_beats = BeatsW'((job_pay_len + 16'd7) >> 3);

  always_comb begin
    tpl_rd.req_ready = tpl_req_ready && (tpl_count < 2'(TplDepth));
    tpl_rd.info_valid = info_pipe[InfoLatency-1];
    tpl_rd.info_len = '0;
    tpl_rd.info_sum = '0;
    tpl_rd.info_ctr_mask = '0;
    tpl_rd.info_tod_bcd = '0;
    tpl_rd.data_valid = (tpl_count != '0) && (tpl_age[0] == 3'(DataAge));
    tpl_rd.data = '0;
    tpl_rd.keep = '1;
    tpl_rd.last = (tpl_left[0] == BeatsW'(1));
`ifndef MZ_FV_NONCE
    tpl_rd.prep_taken = 1'b0;
    tpl_rd.prep_id = '0;
    tpl_rd.prep_tls = 1'b0;
`endif
  end

  always_ff @(posedge clk) begin
    logic [1:0] count;
    logic [TplDepth-1:0][BeatsW-1:0] left;
    logic [TplDepth-1:0][2:0] age;
    count = tpl_count;
    left  = tpl_left;
    age   = tpl_age;
    for (int i = 0; i < TplDepth; i++) begin
      if (age[i] != 3'(DataAge)) begin
        age[i] = age[i] + 1'b1;
      end
    end
    if (tpl_take) begin
      left[0] = left[0] - 1'b1;
    end
    if (tpl_take_last || tpl_drop) begin
      left[0] = left[1];
      age[0]  = age[1];
      count   = count - 1'b1;
    end
    if (tpl_accept) begin
      left[count[0]] = req_beats;
      age[count[0]] = 3'd1;
      count = count + 1'b1;
    end
    if (rst) begin
      info_pipe <= '0;
      tpl_count <= '0;
    end else begin
      info_pipe <= {info_pipe[InfoLatency-2:0], tpl_accept};
      tpl_count <= count;
    end
    tpl_left <= left;
    tpl_age  <= age;
  end

  // The frame builder drops only a payload it requested
  a_flush_owed :
  assert property (@(posedge clk) rst || !tpl_rd.data_flush || tpl_count != '0);

  // Host buffer: data a fixed latency after each grant
  logic [HbufReadLatency-1:0] hbuf_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      hbuf_pipe <= '0;
    end else begin
      hbuf_pipe <= {hbuf_pipe[HbufReadLatency-2:0], hbuf.req && hbuf.gnt};
    end
  end

  always_comb begin
    hbuf.gnt = hbuf_gnt;
    hbuf.rvalid = hbuf_pipe[HbufReadLatency-1];
    hbuf.rdata = '0;
  end

  // Resend data may stop at any beat, and the frame builder then aborts
  always_comb begin
    resend.rdy_valid = 1'b0;
    resend.rdy_sid = '0;
    resend.rdy_seq = '0;
    resend.rdy_len = '0;
    resend.rdy_sum = '0;
    resend.rdy_slot = '0;
    resend.data_valid = resend_data_valid;
    resend.data = '0;
    resend.keep = '1;
    resend.last = 1'b0;
    resend.dry = resend_dry;
  end

  // Ring writer: a beat FIFO and a segment head FIFO that drain at any pace,
  // room reported one cycle late as the ring manager does. They leave reset
  // at any fill, as earlier traffic may have left them, so that a short run
  // also meets a nearly full ring.
  logic [LevelW-1:0] ring_level;
  logic [4:0] ring_heads;
  logic ring_push;
  logic ring_pop;
  logic ring_head_pop;
  logic [LevelW:0] free_beats;
  logic [LevelW:0] bulk_beats;

  assign ring_wr.ready = (ring_level < LevelW'(RingBeats)) &&
      !(ring_wr.first && ring_heads == 5'(RingHeads));
  assign ring_push = ring_wr.valid && ring_wr.ready;
  assign ring_pop = ring_drain && ring_level != '0;
  assign ring_head_pop = ring_head_drain && ring_heads != '0;
  assign free_beats = (LevelW + 1)'(RingBeats) - (LevelW + 1)'(ring_level);
  assign bulk_beats = (free_beats > (LevelW + 1)'(FireReserveBeats + MarginBeats)) ?
      free_beats - (LevelW + 1)'(FireReserveBeats + MarginBeats) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
`ifdef MZ_FV_NONCE
      ring_level <= '0;
      ring_heads <= '0;
`else
      ring_level <= ring_start_level;
      ring_heads <= ring_start_heads;
`endif
      ring_wr.room_bulk <= '0;
      ring_wr.room_fire <= 1'b0;
    end else begin
      ring_level <= ring_level + LevelW'(ring_push) - LevelW'(ring_pop);
      ring_heads <= ring_heads + 5'(ring_push && ring_wr.first) - 5'(ring_head_pop);
      ring_wr.room_bulk <= (ring_heads >= 5'(RingHeads - 3)) ? 16'd0 : 16'(bulk_beats) << 3;
      ring_wr.room_fire <= (free_beats >= (LevelW + 1)'(FireReserveBeats + MarginBeats)) &&
          (ring_heads < 5'(RingHeads - 1));
    end
  end

  always_comb begin
    if (rst) begin
      assume (ring_start_level <= 10'(RingBeats) && ring_start_heads <= 5'(RingHeads));
    end
  end

  assign mac_tx.tready = mac_tready;

  // Frame on the wire: from an accepted beat without tlast to tlast, and any
  // beat offered and not yet taken
  logic in_frame;
  logic offered;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      offered  <= 1'b0;
    end else begin
      if (mac_tx.tvalid && mac_tx.tready) begin
        in_frame <= !mac_tx.tlast;
      end
      offered <= mac_tx.tvalid && !mac_tx.tready;
    end
  end

  a_tvalid_in_frame :
  assert property (@(posedge clk) rst || !in_frame || mac_tx.tvalid);

  a_tvalid_held :
  assert property (@(posedge clk) rst || !offered || mac_tx.tvalid);

  // The room check before a frame keeps every payload copy acceptable
  a_ring_never_refused :
  assert property (@(posedge clk) rst || !ring_wr.valid || ring_wr.ready);

`ifdef MZ_FV_COVER
  // Reach of the bounded runs
  logic [1:0] in_frame_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame_count <= '0;
    end else if (frame_done.valid && in_frame_count != 2'd3) begin
      in_frame_count <= in_frame_count + 1'b1;
    end
  end

  c_fire_whole :
  cover property (@(posedge clk) !rst && frame_done.valid && frame_done.committed &&
                  frame_done.kind == JOB_FIRE);

  c_fire_late_info :
  cover property (@(posedge clk) !rst && u_txb.gen_late_info);

  c_segment_whole :
  cover property (@(posedge clk) !rst && frame_done.valid && frame_done.committed &&
                  frame_done.kind == JOB_HOST_SEG);

  c_two_frames :
  cover property (@(posedge clk) !rst && frame_done.valid && in_frame_count == 2'd2);
`endif
`ifdef MZ_FV_QUEUE
  // Job queue of the sequencer against a reference list of the jobs taken
  // and not yet started or dropped, kept in the order they were taken
  localparam int unsigned QueueIds = 1 << JobIdW;
  localparam int unsigned Waiting = 2;
  localparam int unsigned WaitW = $clog2(Waiting + 1);
  localparam int unsigned FireWaitLimit = 4;

  typedef struct packed {
    job_id_t id;
    job_kind_e kind;
    sid_t sid;
  } queued_t;

  logic q_take;
  logic q_start;
  logic q_drop;
  logic q_leave;
  job_id_t q_leave_id;
  queued_t q_in;
  queued_t q_list[Waiting];
  logic [WaitW-1:0] q_count;
  logic [Waiting-1:0] q_live;
  logic [1:0] q_held;
  logic q_head;
  logic q_tail;

  assign q_take = job.valid && job.ready;
  assign q_start = u_txb.gen_first;
  assign q_drop = u_txb.drop;
  assign q_leave = q_start || q_drop;
  assign q_leave_id = u_txb.frame_id;
  assign q_in = '{id: job.id, kind: job.kind, sid: job.sid};
  assign q_head = u_txb.u_ctl.head;
  assign q_tail = u_txb.u_ctl.tail;

  always_comb begin
    for (int i = 0; i < Waiting; i++) begin
      q_live[i] = WaitW'(i) < q_count;
    end
    for (int i = 0; i < 2; i++) begin
      q_held[i] = u_txb.u_ctl.occ[i] && !u_txb.u_ctl.gen_done[i];
    end
  end

  // Raw frames belong to no session and keep their order among themselves
  function automatic logic same_session(input queued_t a, input queued_t b);
    if ((a.kind == JOB_RAW) || (b.kind == JOB_RAW)) begin
      return (a.kind == JOB_RAW) && (b.kind == JOB_RAW);
    end
    return a.sid == b.sid;
  endfunction

  // The session table gives a job ID again only after the frame result of
  // the job that had it, and issues only the sessions of the build
  logic [QueueIds-1:0] id_out;

  always_ff @(posedge clk) begin
    if (rst) begin
      id_out <= '0;
    end else begin
      for (int v = 0; v < QueueIds; v++) begin
        if (q_take && (job.id == job_id_t'(v))) begin
          id_out[v] <= 1'b1;
        end else if (frame_done.valid && (frame_done.id == job_id_t'(v))) begin
          id_out[v] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!rst && job_valid) begin
      assume (!id_out[job_id]);
      assume (32'(job_sid) < CfgSessions);
    end
  end

  // Update the list: the job that starts or is dropped leaves, the job taken
  // joins at the end
  logic [Waiting-1:0] q_match;
  logic q_known;
  logic q_overflow;

  always_comb begin
    q_known = 1'b0;
    for (int i = 0; i < Waiting; i++) begin
      q_match[i] = q_live[i] && (q_list[i].id == q_leave_id);
      q_known = q_known || q_match[i];
    end
    q_overflow = q_take && (q_count == WaitW'(Waiting)) && !(q_leave && q_known);
  end

  always_ff @(posedge clk) begin
    queued_t next_list[Waiting];
    logic [WaitW-1:0] next_count;
    next_list  = q_list;
    next_count = q_count;
    if (q_leave && q_match[0]) begin
      next_list[0] = q_list[1];
      next_count   = next_count - 1'b1;
    end else if (q_leave && q_match[1]) begin
      next_count = next_count - 1'b1;
    end
    if (q_take && (next_count < WaitW'(Waiting))) begin
      next_list[next_count[0]] = q_in;
      next_count = next_count + 1'b1;
    end
    if (rst) begin
      q_count <= '0;
    end else begin
      q_count <= next_count;
    end
    q_list <= next_list;
  end

  // A fire may pass a host segment of another session or a raw frame that
  // has not started
  function automatic logic passes(input queued_t later, input queued_t older);
    return (later.kind == JOB_FIRE) &&
        ((older.kind == JOB_RAW) || ((older.kind == JOB_HOST_SEG) && (older.sid != later.sid)));
  endfunction

  // Ring of the two slots: with no slot held head and tail meet, and a single
  // held slot is the head, with the tail on the other slot
  a_queue_empty :
  assert property (@(posedge clk) rst || (q_held != '0) || (q_head == q_tail));

  a_queue_single :
  assert property (@(posedge clk) rst || !(q_held == 2'b01 || q_held == 2'b10) ||
                   (q_held[q_head] && (q_tail != q_head)));

  a_queue_done_occupied :
  assert property (@(posedge clk) rst || ((u_txb.u_ctl.gen_done & ~u_txb.u_ctl.occ) == '0));

  // Every frame that starts and every job dropped was taken and is still
  // waiting, and no more than two jobs wait
  a_queue_known :
  assert property (@(posedge clk) rst || !q_leave || q_known);

  a_queue_room :
  assert property (@(posedge clk) rst || !q_overflow);

  // A job starts only when every job of its session taken before it has
  // started or been dropped
  logic q_overtakes;

  assign q_overtakes = q_start && q_match[1] && same_session(q_list[0], q_list[1]);

  a_queue_session_order :
  assert property (@(posedge clk) rst || !q_overtakes);

  // While the port is free the head slot holds the oldest waiting job, or a
  // fire that may pass it
  logic q_front_ok;

  always_comb begin
    q_front_ok = 1'b1;
    if (q_count != '0) begin
      q_front_ok = q_held[q_head] && ((u_txb.frame_id == q_list[0].id) ||
          (q_live[1] && (u_txb.frame_id == q_list[1].id) && passes(q_list[1], q_list[0])));
    end
  end

  a_queue_front :
  assert property (@(posedge clk) rst || u_txb.active || q_front_ok);

  // Progress of fires. The sources answer at once: the MAC takes every beat,
  // template requests and host buffer reads are granted, resend data is
  // ready, the ring is empty at reset and drains every cycle, and no job
  // speculates or carries a second variant. A fire that has no older job
  // ahead of it that it may not pass then never waits FireWaitLimit cycles in
  // which the port is enabled and free. The limit is the part of the
  // tick-to-wire limit of 12 cycles that follows the take of the fire in
  // cycle 8 on an idle port.
  logic prompt;
  logic prompt_now;
  logic [2**SidW-1:0] stop_wide;
  logic [Waiting-1:0] fire_free;
  logic [2:0] fire_wait;

  assign prompt_now = mac_tready && tpl_req_ready && hbuf_gnt && resend_data_valid &&
      ring_drain && ring_head_drain &&
      (!job_valid || (job.spec == SPEC_NONE && !job_alt_valid));

  always_ff @(posedge clk) begin
    if (rst) begin
      prompt <= (ring_start_level == '0) && (ring_start_heads == '0);
    end else if (!prompt_now) begin
      prompt <= 1'b0;
    end
  end

  assign stop_wide = (2 ** SidW)'(job_stop);

  // An older job of a stopped session is dropped ahead of the fire
  always_comb begin
    fire_free[0] = q_live[0] && (q_list[0].kind == JOB_FIRE);
    fire_free[1] = q_live[1] && passes(q_list[1], q_list[0]) &&
        !((q_list[0].kind != JOB_RAW) && stop_wide[q_list[0].sid]);
  end

  always_ff @(posedge clk) begin
    if (rst || !ctrl_enable || u_txb.active || q_leave || (fire_free == '0)) begin
      fire_wait <= '0;
    end else if (fire_wait != '1) begin
      fire_wait <= fire_wait + 1'b1;
    end
  end

  a_queue_fire_progress :
  assert property (@(posedge clk) rst || !prompt || (fire_wait < 3'(FireWaitLimit)));

`ifdef MZ_FV_COVER
  // Meetings of the queue events within the bound
  logic c_accept;
  logic c_swap;
  logic c_drop;
  logic c_end;
  logic [1:0] c_free;

  assign c_accept = u_txb.u_ctl.accept;
  assign c_swap = u_txb.u_ctl.swap;
  assign c_drop = u_txb.u_ctl.drop;
  assign c_end = u_txb.gen_end;
  assign c_free = u_txb.u_ctl.slot_free;

  c_accept_tail_frees :
  cover property (@(posedge clk) !rst && c_accept && c_free[q_tail]);

  c_accept_other_frees :
  cover property (@(posedge clk) !rst && c_accept && c_free[!q_tail]);

  c_accept_end :
  cover property (@(posedge clk) !rst && c_accept && c_end);

  c_accept_drop :
  cover property (@(posedge clk) !rst && c_accept && c_drop);

  c_accept_drop_tail_frees :
  cover property (@(posedge clk) !rst && c_accept && c_drop && c_free[q_tail]);

  c_swap_offer :
  cover property (@(posedge clk) !rst && c_swap && c_accept);

  c_swap_behind :
  cover property (@(posedge clk) !rst && c_swap && !c_accept);

  c_swap_offer_drop :
  cover property (@(posedge clk) !rst && c_swap && c_accept && c_drop);

  c_swap_behind_drop :
  cover property (@(posedge clk) !rst && c_swap && !c_accept && c_drop);

  c_swap_frees :
  cover property (@(posedge clk) !rst && c_swap && (c_free != '0));

  c_drop_other_frees :
  cover property (@(posedge clk) !rst && c_drop && c_free[!q_head]);

  c_end_other_frees :
  cover property (@(posedge clk) !rst && c_end && c_free[!q_head]);

  c_end_accept_frees :
  cover property (@(posedge clk) !rst && c_end && c_accept && c_free[q_tail]);

  c_flush_accept :
  cover property (@(posedge clk) !rst && u_txb.u_ctl.flush_start && c_accept);

  c_flush_drop :
  cover property (@(posedge clk) !rst && u_txb.u_ctl.flushing && c_drop);

  c_two_held :
  cover property (@(posedge clk) !rst && q_held == 2'b11);

  c_later_starts :
  cover property (@(posedge clk) !rst && q_start && q_match[1]);

  c_second_start :
  cover property (@(posedge clk) !rst && q_start && u_txb.u_done.count != '0);

  c_prompt_fire_start :
  cover property (@(posedge clk) !rst && prompt && q_start && u_txb.frame_fire);

  c_prompt_fire_waits :
  cover property (@(posedge clk) !rst && prompt && fire_wait != '0);
`endif
`endif
`ifdef MZ_FV_CTRL_RESEND
  // Invariants that carry the induction for control segments and resends
  logic [1:0] pending;
  logic head_slot;
  logic h_fields;
  logic h_part;
  logic h_sum;
  logic h_hdr_sum;
  logic h_tcp_ready;
  logic beat_active;
  logic [8:0] beat_idx;
  logic skid_full;
  logic skid_last;
  logic [1:0] slot_pipe_ok;
  logic [1:0] slot_pay_ok;

  assign head_slot = u_txb.u_ctl.head;
  assign beat_active = u_txb.u_beat.active;
  assign beat_idx = u_txb.u_beat.beat_idx;
  assign skid_full = u_txb.u_beat.u_out.skid_valid;
  assign skid_last = u_txb.u_beat.u_out.skid_data[7];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      pending[i] = u_txb.u_ctl.occ[i] && !u_txb.u_ctl.gen_done[i];
    end
    slot_pipe_ok[0] = u_txb.g_slot[0].u_hdr.fields_valid || u_txb.g_slot[0].u_hdr.part_valid ||
        u_txb.g_slot[0].u_hdr.sum_valid || u_txb.g_slot[0].u_hdr.hdr_sum_valid;
    slot_pipe_ok[1] = u_txb.g_slot[1].u_hdr.fields_valid || u_txb.g_slot[1].u_hdr.part_valid ||
        u_txb.g_slot[1].u_hdr.sum_valid || u_txb.g_slot[1].u_hdr.hdr_sum_valid;
    slot_pay_ok[0] = u_txb.g_slot[0].u_hdr.pay_sum_valid;
    slot_pay_ok[1] = u_txb.g_slot[1].u_hdr.pay_sum_valid;
    if (head_slot) begin
      h_fields = u_txb.g_slot[1].u_hdr.fields_valid;
      h_part = u_txb.g_slot[1].u_hdr.part_valid;
      h_sum = u_txb.g_slot[1].u_hdr.sum_valid;
      h_hdr_sum = u_txb.g_slot[1].u_hdr.hdr_sum_valid;
      h_tcp_ready = u_txb.g_slot[1].u_hdr.tcp_ready;
    end else begin
      h_fields = u_txb.g_slot[0].u_hdr.fields_valid;
      h_part = u_txb.g_slot[0].u_hdr.part_valid;
      h_sum = u_txb.g_slot[0].u_hdr.sum_valid;
      h_hdr_sum = u_txb.g_slot[0].u_hdr.hdr_sum_valid;
      h_tcp_ready = u_txb.g_slot[0].u_hdr.tcp_ready;
    end
  end

  a_inv_done_occ :
  assert property (@(posedge clk) rst || ((u_txb.u_ctl.gen_done & ~u_txb.u_ctl.occ) == '0));

  a_inv_ring :
  assert property (@(posedge clk) rst || (
      ((u_txb.u_ctl.head ^ u_txb.u_ctl.tail) == (pending[0] ^ pending[1])) &&
      (!(pending[0] ^ pending[1]) || pending[head_slot])));

  a_inv_active_slot :
  assert property (@(posedge clk) rst || !beat_active || pending[head_slot]);

  a_inv_slot_pipe :
  assert property (@(posedge clk) rst || ((pending & ~slot_pipe_ok) == '0));

  a_inv_slot_pay :
  assert property (@(posedge clk) rst || ((pending & ~slot_pay_ok) == '0));

  a_inv_age1 :
  assert property (@(posedge clk) rst || !beat_active || beat_idx < 9'd1 ||
                   h_part || h_sum || h_hdr_sum);

  a_inv_age2 :
  assert property (@(posedge clk) rst || !beat_active || beat_idx < 9'd2 || h_sum || h_hdr_sum);

  a_inv_age3 :
  assert property (@(posedge clk) rst || !beat_active || beat_idx < 9'd3 || h_hdr_sum);

  a_inv_age4 :
  assert property (@(posedge clk) rst || !beat_active || beat_idx < 9'd4 || h_tcp_ready);

  a_inv_skid_out :
  assert property (@(posedge clk) rst || !skid_full || mac_tx.tvalid);

  a_inv_out_mid :
  assert property (@(posedge clk) rst || !(mac_tx.tvalid && !mac_tx.tlast && !skid_full) ||
                   beat_active);

  a_inv_skid_mid :
  assert property (@(posedge clk) rst || !(skid_full && !skid_last) || beat_active);

  // Only control segments and resends: no template, staging or ring copy
  job_kind_e slot_kind0;
  job_kind_e slot_kind1;

  assign slot_kind0 = u_txb.u_ctl.kind_q[0];
  assign slot_kind1 = u_txb.u_ctl.kind_q[1];

  a_inv_kinds :
  assert property (@(posedge clk) rst || (
      (!u_txb.u_ctl.occ[0] || slot_kind0 == JOB_CTRL || slot_kind0 == JOB_RESEND) &&
      (!u_txb.u_ctl.occ[1] || slot_kind1 == JOB_CTRL || slot_kind1 == JOB_RESEND)));

  logic [15:0] slot_len0;
  logic [15:0] slot_len1;

  assign slot_len0 = u_txb.u_ctl.pay_len_q[0];
  assign slot_len1 = u_txb.u_ctl.pay_len_q[1];

  a_inv_ctrl_len :
  assert property (@(posedge clk) rst || (
      (!u_txb.u_ctl.occ[0] || slot_kind0 != JOB_CTRL || slot_len0 == '0) &&
      (!u_txb.u_ctl.occ[1] || slot_kind1 != JOB_CTRL || slot_len1 == '0)));

  a_inv_ctrl_pay :
  assert property (@(posedge clk) rst || !beat_active || u_txb.u_ctl.head_kind != JOB_CTRL ||
                   u_txb.u_beat.pay_left == '0);

  a_inv_no_copy :
  assert property (@(posedge clk) rst || (u_txb.u_copy.u_fifo.count == '0 &&
                                          u_txb.u_copy.inflight == '0));

  // Staging stays idle with no host segment or raw frame, so no slot is
  // staged, skipped or flushing
  a_inv_no_stage :
  assert property (@(posedge clk) rst || (
      !u_txb.u_stage.busy && !u_txb.u_stage.cur_tls && u_txb.u_stage.req_count == '0 &&
      !u_txb.u_stage.skip_q && !u_txb.u_stage.read_valid && !u_txb.u_stage.flush_pending &&
      !u_txb.u_stage.e1_valid && !u_txb.u_stage.e2_valid && !u_txb.u_stage.e3_valid &&
      !u_txb.u_stage.acc_done && !u_txb.u_stage.fold_done && hbuf_pipe == '0));

  a_inv_no_staged_slot :
  assert property (@(posedge clk) rst || (u_txb.u_ctl.staged == '0 && u_txb.u_ctl.skipped == '0 &&
                                          !u_txb.u_ctl.flushing));

  // Bytes left follow the beat count
  a_inv_bytes :
  assert property (@(posedge clk) rst || !beat_active ||
                   (u_txb.u_beat.bytes_left == 12'(u_txb.u_beat.hdr_len) + u_txb.u_beat.pay_len -
                    {beat_idx, 3'b000} && u_txb.u_beat.bytes_left != '0));

  a_inv_frame_open :
  assert property (@(posedge clk) rst || !in_frame || mac_tx.tvalid || beat_active);
`endif

`ifdef MZ_FV_NONCE
  // TLS fires: kills and stops are left out, so every job taken leaves as
  // one frame on the port, in job order
  localparam int unsigned SessIdxW = $clog2(CfgSessions);
  localparam int unsigned Frames = 4;
  localparam int unsigned FrameIdxW = $clog2(Frames);
  localparam int unsigned JobIds = 1 << JobIdW;
  localparam int unsigned BaseHdrBytes = 54;
  localparam int unsigned RecHdrBytes = 5;

  logic job_take;
  logic [JobIdW:0] job_count;
  logic [CfgSessions-1:0] sess_tls_q;

  assign job_take = job.valid && job.ready;
  assign job.stop = '0;

  always_ff @(posedge clk) begin
    sess_tls_q <= sess_tls;
    if (rst) begin
      job_count <= '0;
    end else if (job_take) begin
      job_count <= job_count + 1'b1;
    end
  end

  // Job IDs are not reused within a run, and a second variant follows an
  // earlier fire of its own session with another prepare ID
  sid_t id_sid[JobIds];

  always_ff @(posedge clk) begin
    if (job_take) begin
      id_sid[job_id] <= job_sid;
    end
  end

  always_comb begin
    if (!first_cycle) begin
      assume (sess_tls == sess_tls_q);
    end
    if (job_valid) begin
      assume (32'(job_sid) < CfgSessions);
      assume ({1'b0, job_id} == job_count && job_count < (JobIdW + 1)'(JobIds - 1));
      if (job_alt_valid) begin
        assume ({1'b0, job_alt_lead_id} < job_count && id_sid[job_alt_lead_id] == job_sid);
        assume (job_prep_alt_id != job_prep_id);
      end
    end
  end

  // Preparations: the tag of a TLS variant comes a fixed time after it is
  // taken, and an ID is not prepared again before its tag is in
  logic [mz_ghash_pkg::FixLatency-1:0] tag_pipe;
  prep_id_t tag_pipe_id[mz_ghash_pkg::FixLatency];
  logic prep_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < PrepIds; p++) begin
        prep_round[p] <= '0;
      end
      tag_pipe <= '0;
    end else begin
      if (prep_taken) begin
        prep_round[prep_taken_id] <= prep_round[prep_taken_id] + 1'b1;
      end
      tag_pipe <= {tag_pipe[mz_ghash_pkg::FixLatency-2:0], prep_taken};
    end
    tag_pipe_id[0] <= prep_taken_id;
    for (int i = 1; i < mz_ghash_pkg::FixLatency; i++) begin
      tag_pipe_id[i] <= tag_pipe_id[i-1];
    end
  end

  always_comb begin
    prep_busy = 1'b0;
    for (int i = 0; i < mz_ghash_pkg::FixLatency; i++) begin
      if (tag_pipe[i] && tag_pipe_id[i] == prep_taken_id) begin
        prep_busy = 1'b1;
      end
    end
    if (prep_taken) begin
      assume (!rst && !prep_busy);
    end
  end

  assign tpl_rd.prep_taken = prep_taken;
  assign tpl_rd.prep_id = prep_taken_id;
  assign tpl_rd.prep_tls = 1'b1;

  always_comb begin
    tag.valid = tag_pipe[mz_ghash_pkg::FixLatency-1];
    tag.id = job_id_t'(tag_pipe_id[mz_ghash_pkg::FixLatency-1]);
    tag.alt = 1'b0;
    tag.gcm_tag = '0;
    tag.tcp_sum = '0;
    tag.stale = 1'b0;
  end

  // Frames from job take to the last beat on the port
  typedef struct packed {
    sid_t sid;
    logic tls;
    logic [7:0] rec;
    logic alt_valid;
    job_id_t lead_id;
    logic [7:0] alt_rec;
    logic [6:0] hdr_bytes;
    logic [TmplLenW-1:0] body_len;
  } frame_t;

  frame_t frame_q[Frames];
  logic [FrameIdxW:0] frame_count;
  frame_t frame_in;
  frame_t frame_head;
  logic port_take;
  logic port_end;
  logic [6:0] port_beat;

  assign port_take  = mac_tx.tvalid && mac_tx.tready;
  assign port_end   = port_take && mac_tx.tlast;
  assign frame_head = frame_q[0];

  always_comb begin
    frame_in.sid = job_sid;
    frame_in.tls = job.mode != MODE_TCP;
    frame_in.rec = job_rec;
    frame_in.alt_valid = job_alt_valid;
    frame_in.lead_id = job_alt_lead_id;
    frame_in.alt_rec = job_alt_rec;
    frame_in.hdr_bytes = 7'(BaseHdrBytes) + (vlan_in ? 7'd4 : 7'd0) + (ts_in ? 7'd12 : 7'd0);
    frame_in.body_len = TmplLenW'(job_pay_len - 16'(TlsOverhead));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_count <= '0;
      port_beat   <= '0;
    end else begin
      frame_count <= frame_count + (FrameIdxW + 1)'(job_take) - (FrameIdxW + 1)'(port_end);
      if (port_take) begin
        port_beat <= mac_tx.tlast ? '0 : port_beat + 1'b1;
      end
    end
    if (port_end) begin
      for (int i = 0; i < Frames - 1; i++) begin
        frame_q[i] <= frame_q[i+1];
      end
    end
    if (job_take) begin
      frame_q[FrameIdxW'(frame_count-(FrameIdxW+1)'(port_end))] <= frame_in;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (frame_count < (FrameIdxW + 1)'(Frames));
    end
  end

  a_port_frame_known :
  assert property (@(posedge clk) rst || !mac_tx.tvalid || frame_count != '0);

  // Outcome of every frame, known at its checksum beat or its end
  logic [JobIds-1:0] id_passed;
  logic [JobIds-1:0] id_aborted;

  always_ff @(posedge clk) begin
    if (rst) begin
      id_passed  <= '0;
      id_aborted <= '0;
    end else begin
      if (frame_done.pass_valid) begin
        id_passed[frame_done.pass_id] <= 1'b1;
      end
      if (frame_done.valid && !frame_done.committed) begin
        id_aborted[frame_done.id] <= 1'b1;
      end
    end
  end

  // Record of the head frame: the second variant's when its lead aborted
  logic [7:0] head_rec;
  logic head_watched;

  assign head_rec = (frame_head.alt_valid && id_aborted[frame_head.lead_id]) ?
      frame_head.alt_rec : frame_head.rec;
  assign head_watched = frame_head.tls && frame_head.sid == watch_sid && head_rec == watch_rec;

  // Keystream buffer: every read is granted at once, as the buffer does,
  // because a fire whose reads wait can run dry inside its frame. The
  // watched block holds watch_data while its slot holds
  // the watched record, and every other read returns its complement. The
  // bytes of watch_data differ from each other and from every byte of the
  // complement, with or without the content type, so that a byte taken from
  // any other block, slot or lane shows. The slot is rebuilt at any time,
  // except while a frame of the session that may read it is taken and not
  // ended.
  logic watch_slot;
  logic watch_frozen;
  logic [SidW+8+mz_aes_pkg::KsBlockW-1:0] watch_q;
  mz_aes_pkg::block_t watch_data;

  always_comb begin
    for (int b = 0; b < mz_aes_pkg::BlockW / 8; b++) begin
      watch_data[8*b+:8] = 8'hA0 + 8'(b);
    end
  end

  always_ff @(posedge clk) begin
    watch_q <= {watch_sid, watch_rec, watch_block};
  end

  logic [mz_aes_pkg::KsReadLatency-1:0] ks_pipe;
  logic [mz_aes_pkg::KsReadLatency-1:0] ks_pipe_watch;
  logic ks_read_watch;

  function automatic logic uses_slot(input frame_t frame, input sid_t sid, input logic slot);
    return frame.tls && frame.sid == sid &&
        (frame.rec[0] == slot || (frame.alt_valid && frame.alt_rec[0] == slot));
  endfunction

  always_comb begin
    watch_frozen = job_take && uses_slot(frame_in, watch_sid, watch_rec[0]);
    for (int i = 0; i < Frames; i++) begin
      if (FrameIdxW'(i) < frame_count[FrameIdxW-1:0] || frame_count[FrameIdxW]) begin
        watch_frozen = watch_frozen || uses_slot(frame_q[i], watch_sid, watch_rec[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !watch_frozen) begin
      watch_slot <= watch_slot_next;
    end
  end

  // A fire is taken only on records that its slots hold
  always_comb begin
    if (job_valid && job.mode != MODE_TCP && job_sid == watch_sid) begin
      if (job_rec[0] == watch_rec[0]) begin
        assume (watch_slot == (job_rec == watch_rec));
      end
      if (job_alt_valid && job_alt_rec[0] == watch_rec[0]) begin
        assume (watch_slot == (job_alt_rec == watch_rec));
      end
    end
    if (!first_cycle) begin
      assume (watch_q == {watch_sid, watch_rec, watch_block});
    end
  end

  assign ks_read_watch = ks_fire.sid == watch_sid && ks_fire.slot == watch_rec[0] &&
      ks_fire.block == watch_block && watch_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      ks_pipe <= '0;
    end else begin
      ks_pipe <= {ks_pipe[mz_aes_pkg::KsReadLatency-2:0], ks_fire.req && ks_fire.gnt};
    end
    ks_pipe_watch <= {ks_pipe_watch[mz_aes_pkg::KsReadLatency-2:0], ks_read_watch};
  end

  always_comb begin
    ks_fire.gnt  = 1'b1;
    ks_fire.rsp  = ks_pipe[mz_aes_pkg::KsReadLatency-1];
    ks_fire.data = ks_pipe_watch[mz_aes_pkg::KsReadLatency-1] ? watch_data : ~watch_data;
  end

  // Every byte of the watched block on the port is the plaintext, which the
  // template model leaves zero, or the content type, under watch_data
  logic cipher_ok;
  logic cipher_beat;
  logic cipher_sent;
  logic [2:0] watch_lanes;

  always_comb begin
    cipher_ok   = 1'b1;
    cipher_beat = 1'b0;
    watch_lanes = '0;
    for (int l = 0; l < MacDataW / 8; l++) begin
      logic [9:0] pos;
      logic [9:0] start;
      logic [9:0] offset;
      logic [7:0] expect_byte;
      pos = {port_beat, 3'b000} + 10'(l);
      start = 10'(frame_head.hdr_bytes) + 10'(RecHdrBytes);
      offset = pos - start;
      expect_byte = watch_data[8*offset[3:0]+:8] ^ ((offset == 10'(frame_head.body_len)) ? 8'h17 : 8'h00);
      if (frame_head.tls && pos >= start && offset <= 10'(frame_head.body_len)) begin
        cipher_beat = 1'b1;
        if (head_watched && (offset[9:4] + 6'd1) == 6'(watch_block)) begin
          watch_lanes = watch_lanes + 1'b1;
          if (mac_tx.tdata[8*l+:8] != expect_byte || !mac_tx.tkeep[l]) begin
            cipher_ok = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || port_end) begin
      cipher_sent <= 1'b0;
    end else if (port_take && cipher_beat) begin
      cipher_sent <= 1'b1;
    end
  end

  a_cipher_own_block :
  assert property (@(posedge clk) rst || !port_take || cipher_ok);

  // An aborted fire puts no ciphertext byte on the port, so that its record
  // can be used again
  a_abort_no_cipher :
  assert property (@(posedge clk) rst || !(port_take && mac_tx.tuser &&
                                           (cipher_sent || cipher_beat)));

`ifdef MZ_FV_COVER
  c_cipher_watch :
  cover property (@(posedge clk) !rst && port_take && watch_lanes != '0);

  c_cipher_watch_alt :
  cover property (@(posedge clk) !rst && port_take && watch_lanes != '0 && frame_head.alt_valid &&
                  id_aborted[frame_head.lead_id]);

  c_cipher_watch_lead_passed :
  cover property (@(posedge clk) !rst && port_take && watch_lanes != '0 && frame_head.alt_valid &&
                  !id_aborted[frame_head.lead_id]);

  c_tls_abort :
  cover property (@(posedge clk) !rst && port_end && mac_tx.tuser && frame_head.tls);
`endif
`ifdef MZ_FV_REACH_CIPHER
  // Reach run: a byte of the watched block goes out
  a_reach_cipher :
  assert property (@(posedge clk) rst || !(port_take && watch_lanes != '0));
`endif
`ifdef MZ_FV_REACH_ABORT
  // Reach run: a TLS fire ends aborted
  a_reach_abort :
  assert property (@(posedge clk) rst || !(port_end && mac_tx.tuser && frame_head.tls));
`endif
`ifdef MZ_FV_REACH_ALT
  // Reach run: a byte of the watched block goes out in a second variant
  a_reach_alt :
  assert property (@(posedge clk) rst || !(port_take && watch_lanes != '0 &&
                                           frame_head.alt_valid &&
                                           id_aborted[frame_head.lead_id]));
`endif
`endif
endmodule
