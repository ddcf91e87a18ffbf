// Trigger unit

module mz_trig
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,
    mz_axis_if.dst tick,
    mz_cmd_if.dst cmd,
    mz_done_if.src done,
    mz_hit_if.src hit,
    mz_install_if.dst install,
    mz_gen_if.src gen,
    mz_bind_if.dst binding,
    mz_fire_rpt_if.dst fire_rpt
);
  // Tick intake
  logic beat1_expected;
  logic ticks_enabled;
  logic beat0_accept;
  logic beat0_take;
  logic beat1_take;
  tick_beat0_t beat0_in;
  tick_beat0_t beat0_q;
  logic read_tick;
  logic [InstrW-1:0] tick_instr;
  side_e tick_side;
  logic signed [PriceW-1:0] tick_price;
  tick_beat1_t beat1_q;
  logic row_load;
  logic [Banks-1:0][BucketW-1:0] row_next;
  logic [Banks-1:0][BucketW-1:0] read_bucket;
  logic [Banks-1:0][BucketW-1:0] tick_bucket;
  logic compare_pending;
  logic compare_valid;
  logic beat1_held;
  logic ahead_pending;
  logic select_fire;
  logic slot_room;
  logic read_slot;
  logic enter_slot;

  // Table
  logic table_rd_en;
  entry_t [BankCands-1:0] rd_entry;
  logic [BankCands-1:0] rd_valid;
  entry_t [CfgCamEntries-1:0] cam_entry;
  logic [CfgCamEntries-1:0] cam_valid;
  logic [Banks-1:0][CfgBankBuckets-1:0][CfgWays-1:0] free_ways;
  logic upd_rd_req;
  logic read_upd;
  logic [Banks-1:0][BucketW-1:0] upd_rd_bucket;
  logic [1:0] place_en;
  loc_t [1:0] place_loc;
  entry_t [1:0] place_entry;
  logic vacate_en;
  loc_t vacate_loc;

  // Update in flight and reservations shown to it
  logic fwd_bank;
  logic fwd_cam;
  logic fwd_after;
  logic [1:0] fwd_place;
  logic fwd_vacate;
  logic [BankCands-1:0] vacate_here;
  logic [1:0][BankCands-1:0] place_here;
  logic [CfgCamEntries-1:0] vacate_cam_here;
  logic [1:0][CfgCamEntries-1:0] place_cam_here;
  entry_t [BankCands-1:0] cmp_entry;
  logic [BankCands-1:0] cmp_valid;
  entry_t [CfgCamEntries-1:0] cmp_cam_entry;
  logic [CfgCamEntries-1:0] cmp_cam_valid;
  logic select_q1;
  logic select_q2;
  reserve_t rsv_now;
  reserve_t rsv_recent;

  // Select stage and write-back
  logic [BankCands-1:0] ahead_hit;
  logic [Banks-1:0][BucketW-1:0] ahead_bucket;
  logic [BankCands-1:0] ahead_reserved;
  logic [Cands-1:0] hit_vec;
  logic [Cands-1:0] last_fire;
  logic [Cands-1:0][FiresW-1:0] fires_left;
  hit_rec_t [Cands-1:0] cand_rec;
  entry_t [BankCands-1:0] bank_entry;
  logic [Groups-1:0][GroupSize-1:0][GroupSize-1:0] beats;
  logic wb_valid;
  logic [BankCands-1:0] wb_en;
  logic [Banks-1:0][BucketW-1:0] wb_bucket;
  entry_t [BankCands-1:0] wb_entry;
  logic [CfgCamEntries-1:0] cam_fires_en;
  logic [CfgCamEntries-1:0][FiresW-1:0] cam_fires;

  // Ordering and output
  logic [SlotW:0] slots_used;
  logic out_room;
  logic out_take;
  logic out_valid;
  logic out_fresh;
  hit_rec_t out_rec;
  tick_t out_tick;
  logic out_first;
  logic out_last;
  logic refuse_now;
  refuse_reason_e reason_now;
  logic refuse_held;
  refuse_reason_e reason_held;
  logic refuse;
  refuse_reason_e reason;
  typedef struct packed {
    logic   cand;
    aside_e code;
  } aside_t;
  aside_t [1:0] place_aside;
  aside_t [Cands-1:0] cand_aside;
  logic [Cands-1:0] aside_cand;
  aside_e [Cands-1:0] aside_code;
  logic out_aside;
  aside_e out_aside_reason;

  // Retirement and use
  logic retire_push;
  logic retire_push_q;
  retire_t retire_in;
  retire_t retire_out;
  logic retire_pop;
  logic retire_empty;
  logic retire_full;
  logic [$clog2(RetireDepth+1)-1:0] retire_count;
  logic use_room;
  trg_t query_trg;
  logic [OutFires-1:0] out_match;
  logic [HitSlots*Cands:0] wait_match;
  logic [OutFires-1:0] out_match_q;
  logic [HitSlots*Cands:0] wait_match_q;
  logic [7:0] query_count;
  logic query_pending;
  logic info_rd;
  logic [TmplIdxW-1:0] info_tmpl;
  tmpl_info_t info;
  logic info_bound;
  logic arm_inc;
  tmpl_t arm_tmpl;
  logic free_dec;
  tmpl_t free_tmpl;

  // Sessions
  logic [CfgSessions-1:0] active;
  gen_t [CfgSessions-1:0] cur_gen;
  logic [CfgSessions-1:0] killed;
  logic [CfgSessions-1:0] drained;
  logic alloc_en;
  sid_t alloc_sid;
  gen_t alloc_gen;
  logic free_en;
  sid_t free_sid;
  gen_t free_gen;
  cmd_install_w0_t install_head;
  logic unused_fields;
  logic init_sweep_done;

  assign beat0_in = tick_beat0_t'(tick.tdata);
  assign slot_room = (32'(slots_used) + 32'(compare_valid) + 32'(compare_pending) + 32'(read_tick)) <
      HitSlots;
  assign tick.tready = beat1_expected || (init_sweep_done && ticks_enabled && slot_room);
  assign beat0_accept = tick.tvalid && tick.tready && !beat1_expected;
  assign beat1_take = tick.tvalid && tick.tready && beat1_expected;
  assign init_done = init_sweep_done;

  // Drop a beat 0 that carries tlast. A beat 1 is taken whatever its tlast.
  assign beat0_take = beat0_accept && !tick.tlast;

  // Hold new ticks while CTRL.enable is 0. A tick whose beat 0 is in still
  // takes its beat 1, so the lookup never waits on a half tick.
  always_ff @(posedge clk) begin
    if (rst) begin
      ticks_enabled <= 1'b0;
    end else begin
      ticks_enabled <= cfg.enable;
    end
  end

  // Updates read in any cycle in which no tick reads, and enter the tick
  // order only where the tick ahead also has its beat 1
  assign read_slot  = !beat0_take;
  assign enter_slot = !read_tick && (!beat1_expected || beat1_take);

  // Register the rows to read next, a beat 0 ahead of an update. The table
  // keeps copies of the row address for its macros and free-way lookups.
  always_ff @(posedge clk) begin
    if (rst) begin
      read_upd <= 1'b0;
    end else begin
      read_upd <= upd_rd_req && read_slot;
    end
  end

  assign row_load = beat0_take || upd_rd_req;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      row_next[b] = beat0_take ? bucket_of(1'(b), beat0_in.instr) : upd_rd_bucket[b];
    end
  end

  always_ff @(posedge clk) begin
    if (row_load) begin
      read_bucket <= row_next;
    end
  end

  assign table_rd_en = read_tick || read_upd;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat1_expected <= 1'b0;
      read_tick <= 1'b0;
      compare_pending <= 1'b0;
      compare_valid <= 1'b0;
      beat1_held <= 1'b0;
      ahead_pending <= 1'b0;
    end else begin
      if (beat0_take) begin
        beat1_expected <= 1'b1;
      end else if (beat1_take) begin
        beat1_expected <= 1'b0;
      end
      read_tick <= beat0_take;
      compare_pending <= read_tick;
      if (compare_pending) begin
        compare_valid <= 1'b1;
      end else if (select_fire) begin
        compare_valid <= 1'b0;
      end
      if (beat1_take) begin
        beat1_held <= 1'b1;
      end else if (select_fire) begin
        beat1_held <= 1'b0;
      end
      // The tick ahead has not written its reservations back yet
      if (read_tick) begin
        ahead_pending <= compare_valid || wb_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat0_take) begin
      beat0_q <= beat0_in;
    end
    if (read_tick) begin
      tick_instr  <= beat0_q.instr;
      tick_side   <= beat0_q.side;
      tick_price  <= beat0_q.price;
      tick_bucket <= read_bucket;
    end
    if (beat1_take) begin
      beat1_q <= tick_beat1_t'(tick.tdata);
    end
  end

  assign select_fire = compare_valid && beat1_held;

  mz_trig_table u_table (
      .clk(clk),
      .rst(rst),
      .row_load(row_load),
      .row_next(row_next),
      .rd_en(table_rd_en),
      .rd_entry(rd_entry),
      .rd_valid(rd_valid),
      .cam_entry(cam_entry),
      .cam_valid(cam_valid),
      .free_ways(free_ways),
      .wb_en(wb_en),
      .wb_bucket(wb_bucket),
      .wb_entry(wb_entry),
      .cam_fires_en(cam_fires_en),
      .cam_fires(cam_fires),
      .place_en(place_en),
      .place_loc(place_loc),
      .place_entry(place_entry),
      .vacate_en(vacate_en),
      .vacate_loc(vacate_loc)
  );

  // Match the places of the update in flight against the rows a tick is
  // reading and the CAM entries, a cycle ahead of the compare. The places
  // hold still for two cycles before they are shown.
  always_ff @(posedge clk) begin
    for (int i = 0; i < BankCands; i++) begin
      loc_t here;
      here = '0;
      here.bank = 1'(i / CfgWays);
      here.bucket = read_bucket[i/CfgWays];
      here.way = WayW'(i % CfgWays);
      vacate_here[i] <= same_place(vacate_loc, here);
      for (int p = 0; p < 2; p++) begin
        place_here[p][i] <= same_place(place_loc[p], here);
      end
    end
    for (int c = 0; c < CfgCamEntries; c++) begin
      loc_t here;
      here = '0;
      here.cam = 1'b1;
      here.cam_index = CamW'(c);
      vacate_cam_here[c] <= same_place(vacate_loc, here);
      for (int p = 0; p < 2; p++) begin
        place_cam_here[p][c] <= same_place(place_loc[p], here);
      end
    end
  end

  // Mask fires the tick ahead reserved on the same rows, and show the
  // update in flight. An update entered after the tick ahead already holds
  // its reservations, so the mask applies only to ticks after the update.
  always_comb begin
    for (int i = 0; i < BankCands; i++) begin
      cmp_entry[i] = rd_entry[i];
      cmp_valid[i] = rd_valid[i];
      ahead_reserved[i] = ahead_pending && ahead_hit[i] &&
          (ahead_bucket[i/CfgWays] == tick_bucket[i/CfgWays]);
      if (fwd_bank && fwd_vacate && vacate_here[i]) begin
        cmp_valid[i] = 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        if (fwd_bank && fwd_place[p] && place_here[p][i]) begin
          cmp_entry[i] = place_entry[p];
          cmp_valid[i] = 1'b1;
          ahead_reserved[i] = ahead_reserved[i] && fwd_after;
        end
      end
    end
    for (int c = 0; c < CfgCamEntries; c++) begin
      cmp_cam_entry[c] = cam_entry[c];
      cmp_cam_valid[c] = cam_valid[c];
      if (fwd_cam && fwd_vacate && vacate_cam_here[c]) begin
        cmp_cam_valid[c] = 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        if (fwd_cam && fwd_place[p] && place_cam_here[p][c]) begin
          cmp_cam_entry[c] = place_entry[p];
          cmp_cam_valid[c] = 1'b1;
        end
      end
    end
  end

  // Reservations for the update's copies of table entries
  always_ff @(posedge clk) begin
    if (rst) begin
      select_q1 <= 1'b0;
      select_q2 <= 1'b0;
    end else begin
      select_q1 <= select_fire;
      select_q2 <= select_q1;
    end
  end

  always_comb begin
    rsv_now.valid = select_fire;
    rsv_now.hit = hit_vec;
    rsv_now.bucket = tick_bucket;
    rsv_now.fires = fires_left;
    rsv_recent.valid = select_q1 || select_q2;
    rsv_recent.hit = {{CfgCamEntries{1'b0}}, ahead_hit};
    rsv_recent.bucket = ahead_bucket;
    for (int i = 0; i < Cands; i++) begin
      rsv_recent.fires[i] = (i < BankCands) ? wb_entry[i%BankCands].fires : '0;
    end
  end

  mz_trig_cmp u_cmp (
      .clk(clk),
      .load(compare_pending),
      .tick_instr(tick_instr),
      .tick_side(tick_side),
      .tick_price(tick_price),
      .rd_entry(cmp_entry),
      .rd_valid(cmp_valid),
      .cam_entry(cmp_cam_entry),
      .cam_valid(cmp_cam_valid),
      .ahead_reserved(ahead_reserved),
      .hit(hit_vec),
      .last_fire(last_fire),
      .fires_left(fires_left),
      .rec(cand_rec),
      .bank_entry(bank_entry),
      .beats(beats)
  );

  // Decide at the compare which candidates the session, kill and rate checks
  // refuse. Their hits leave beside the arming order, so that they never hold
  // the hits of a later tick. The places of the update in flight are checked
  // on their own and picked last, so that the wide forward selects do not
  // lead into the session lookup.
  function automatic aside_t session_aside(input logic [SessIdxW-1:0] index, input gen_t cand_gen);
    aside_t result;
    result.cand = 1'b1;
    result.code = ASIDE_SESSION;
    if (active[index] && cand_gen == cur_gen[index]) begin
      if (killed[index]) begin
        result.code = ASIDE_KILL;
      end else if (drained[index]) begin
        result.code = ASIDE_RATE;
      end else begin
        result.cand = 1'b0;
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      place_aside[p] = session_aside(SessIdxW'(place_entry[p].sid), place_entry[p].gen);
    end
    for (int i = 0; i < BankCands; i++) begin
      cand_aside[i] = session_aside(SessIdxW'(rd_entry[i].sid), rd_entry[i].gen);
      for (int p = 0; p < 2; p++) begin
        if (fwd_bank && fwd_place[p] && place_here[p][i]) begin
          cand_aside[i] = place_aside[p];
        end
      end
    end
    for (int c = 0; c < CfgCamEntries; c++) begin
      cand_aside[BankCands+c] = session_aside(SessIdxW'(cam_entry[c].sid), cam_entry[c].gen);
      for (int p = 0; p < 2; p++) begin
        if (fwd_cam && fwd_place[p] && place_cam_here[p][c]) begin
          cand_aside[BankCands+c] = place_aside[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_pending) begin
      for (int i = 0; i < Cands; i++) begin
        aside_cand[i] <= cand_aside[i].cand;
        aside_code[i] <= cand_aside[i].code;
      end
    end
  end

  // Reserve fires and write them back
  always_ff @(posedge clk) begin
    if (rst) begin
      wb_valid <= 1'b0;
      wb_en <= '0;
    end else begin
      wb_valid <= select_fire;
      wb_en <= select_fire ? hit_vec[BankCands-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_fire) begin
      ahead_hit <= hit_vec[BankCands-1:0];
      ahead_bucket <= tick_bucket;
      wb_bucket <= tick_bucket;
      for (int i = 0; i < BankCands; i++) begin
        wb_entry[i] <= bank_entry[i];
        wb_entry[i].fires <= fires_left[i];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CfgCamEntries; c++) begin
      cam_fires_en[c] = select_fire && hit_vec[BankCands+c];
      cam_fires[c] = fires_left[BankCands+c];
    end
  end

  mz_trig_order u_order (
      .clk(clk),
      .rst(rst),
      .in_valid(select_fire),
      .in_hit(hit_vec & ~aside_cand),
      .in_aside(hit_vec & aside_cand),
      .in_aside_reason(aside_code),
      .in_last_fire(last_fire),
      .in_rec(cand_rec),
      .in_beats(beats),
      .in_tick({
        tick_instr, tick_side, tick_price, beat1_q.qty, beat1_q.feed_seq, beat1_q.feed_time
      }),
      .slots_used(slots_used),
      .out_room(out_room),
      .out_take(out_take),
      .out_valid(out_valid),
      .out_fresh(out_fresh),
      .out_rec(out_rec),
      .out_tick(out_tick),
      .out_first(out_first),
      .out_last(out_last),
      .out_aside(out_aside),
      .out_aside_reason(out_aside_reason),
      .busy_sessions(hit.busy),
      .query_trg(query_trg),
      .query_match(wait_match)
  );

  // Decide refusals when a hit is first shown and keep them
  always_ff @(posedge clk) begin
    if (out_fresh) begin
      refuse_held <= refuse_now;
      reason_held <= reason_now;
    end
  end

  // A hit refused at the compare keeps that refusal
  always_comb begin
    refuse = out_fresh ? refuse_now : refuse_held;
    reason = out_fresh ? reason_now : reason_held;
    if (out_aside) begin
      refuse = 1'b1;
      reason = aside_reason(out_aside_reason);
    end
  end

  assign out_take = out_valid && hit.ready;
  // The push is registered, so one more place is kept for it
  assign out_room = use_room && (32'(retire_count) + 3 <= RetireDepth);

  // Fields this unit has no use for
  assign unused_fields = ^{out_rec.stamp, beat0_q.reserved, beat0_q.reserved_b, install_head[95:0]};

  assign hit.valid = out_valid;
  assign hit.trg = out_rec.trg;
  assign hit.tmpl = out_rec.tmpl;
  assign hit.sid = out_rec.sid;
  assign hit.gen = out_rec.gen;
  assign hit.spec = out_rec.spec;
  assign hit.ctr_mask = out_rec.ctr_mask;
  assign hit.tmpl_len = out_rec.len;
  assign hit.tick = out_tick;
  assign hit.tick_first = out_first;
  assign hit.tick_last = out_last;
  assign hit.refuse = refuse;
  assign hit.reason = refuse ? reason : RSN_PEER_WINDOW;

  // Retire a trigger after its last fire or a stale hit. The table has freed
  // the place of a last fire already, so the record carries the template and
  // session that the place may no longer hold.
  assign retire_push = out_take && (out_rec.last_fire || (refuse && reason == RSN_SESSION));

  always_ff @(posedge clk) begin
    if (rst) begin
      retire_push_q <= 1'b0;
    end else begin
      retire_push_q <= retire_push;
    end
  end

  always_ff @(posedge clk) begin
    retire_in.trg  <= out_rec.trg;
    retire_in.tmpl <= out_rec.tmpl;
    retire_in.sid  <= out_rec.sid;
    retire_in.gen  <= out_rec.gen;
  end

  mz_fifo #(
      .Width($bits(retire_t)),
      .Depth(RetireDepth)
  ) u_retire (
      .clk  (clk),
      .rst  (rst),
      .push (retire_push_q),
      .wdata(retire_in),
      .pop  (retire_pop),
      .rdata(retire_out),
      .empty(retire_empty),
      .full (retire_full),
      .count(retire_count)
  );

  mz_trig_use u_use (
      .clk(clk),
      .rst(rst),
      .bind_valid(binding.valid),
      .bind_tmpl(TmplIdxW'(binding.tmpl)),
      .bind_info({binding.sid, binding.ctr_mask, binding.len}),
      .tmpl_busy(binding.tmpl_busy),
      .info_rd(info_rd),
      .info_tmpl(info_tmpl),
      .info(info),
      .info_bound(info_bound),
      .hit_take(out_take),
      .hit_trg(out_rec.trg),
      .hit_tmpl(out_rec.tmpl),
      .report_valid(fire_rpt.valid),
      .report_trg(fire_rpt.trg),
      .report_tmpl(fire_rpt.tmpl),
      .arm_inc(arm_inc),
      .arm_tmpl(arm_tmpl),
      .free_dec(free_dec),
      .free_tmpl(free_tmpl),
      .query_trg(query_trg),
      .query_match(out_match),
      .out_room(use_room)
  );

  assign install_head = cmd_install_w0_t'(install.words[0]);

  mz_trig_rate u_rate (
      .clk(clk),
      .rst(rst),
      .install_valid(install.valid),
      .install_sid(install.sid),
      .install_gen(install.gen),
      .install_active(install.active),
      .install_rate_burst(install_head.rate_burst),
      .install_rate_period(install_head.rate_period),
      .kill_all(cfg.kill_all),
      .kill_sess(cfg.kill_sess),
      .timer_tick(cfg.timer_tick),
      .alloc_en(alloc_en),
      .alloc_sid(alloc_sid),
      .alloc_gen(alloc_gen),
      .free_en(free_en),
      .free_sid(free_sid),
      .free_gen(free_gen),
      .query_sid(SessIdxW'(out_rec.sid)),
      .query_gen(out_rec.gen),
      .refuse(refuse_now),
      .reason(reason_now),
      .consume_en(out_take && !refuse),
      .consume_sid(out_rec.sid),
      .active(active),
      .cur_gen(cur_gen),
      .killed(killed),
      .drained(drained),
      .install_block(gen.install_block)
  );

  // Register the wide compare against one trigger, then count it in a tree
  always_ff @(posedge clk) begin
    out_match_q  <= out_match;
    wait_match_q <= wait_match;
  end

  mz_trig_count #(
      .Width(OutFires + HitSlots * Cands + 1)
  ) u_count (
      .clk  (clk),
      .bits ({wait_match_q, out_match_q}),
      .count(query_count)
  );

  always_ff @(posedge clk) begin
    query_pending <= wait_match_q != '0;
  end

  mz_trig_upd u_upd (
      .clk(clk),
      .rst(rst),
      .init_done(init_sweep_done),
      .cmd_valid(cmd.valid),
      .cmd_ready(cmd.ready),
      .cmd_words(cmd.words[1:0]),
      .cmd_nwords(cmd.nwords),
      .done_valid(done.valid),
      .done_ready(done.ready),
      .done_tag(done.tag),
      .done_opcode(done.opcode),
      .done_status(done.status),
      .done_detail(done.detail),
      .retire_valid(!retire_empty),
      .retire_rec(retire_out),
      .retire_pop(retire_pop),
      .read_slot(read_slot),
      .enter_slot(enter_slot),
      .rsv_now(rsv_now),
      .gone_now(hit_vec & last_fire),
      .rsv_recent(rsv_recent),
      .free_ways(free_ways),
      .cam_entry(cam_entry),
      .cam_valid(cam_valid),
      .rd_req(upd_rd_req),
      .rd_bucket(upd_rd_bucket),
      .rd_entry(rd_entry),
      .place_en(place_en),
      .place_loc(place_loc),
      .place_entry(place_entry),
      .vacate_en(vacate_en),
      .vacate_loc(vacate_loc),
      .fwd_bank(fwd_bank),
      .fwd_cam(fwd_cam),
      .fwd_after(fwd_after),
      .fwd_place(fwd_place),
      .fwd_vacate(fwd_vacate),
      .info_rd(info_rd),
      .info_tmpl(info_tmpl),
      .info(info),
      .info_bound(info_bound),
      .arm_inc(arm_inc),
      .arm_tmpl(arm_tmpl),
      .free_dec(free_dec),
      .free_tmpl(free_tmpl),
      .query_trg(query_trg),
      .query_count(query_count),
      .query_pending(query_pending),
      .active(active),
      .cur_gen(cur_gen),
      .alloc_en(alloc_en),
      .alloc_sid(alloc_sid),
      .alloc_gen(alloc_gen),
      .free_en(free_en),
      .free_sid(free_sid),
      .free_gen(free_gen),
      .stamp_next(gen.stamp_next)
  );

  // Statistics
  always_comb begin
    stat.inc = '0;
    stat.inc[int'(STAT_TICKS)] = beat1_take;
    stat.inc[int'(STAT_TICK_HOLDS)] = tick.tvalid && !tick.tready;
    stat.ddr_error = 1'b0;
    stat.rx_drop = 1'b0;
  end

endmodule
