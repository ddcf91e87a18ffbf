// Trigger unit checker

module mz_trig_chk
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic tick_valid,
    input logic tick_ready,
    input logic tick_last,
    input logic beat1_expected,
    input logic ticks_enabled,
    input logic beat0_take,
    input logic read_tick,
    input logic read_upd,
    input logic fwd_bank,
    input logic [1:0] place_en,
    input logic vacate_en,
    input logic wb_valid,
    input logic [SlotW:0] slots_used,
    input logic hit_valid,
    input logic hit_ready,
    input logic [TrgW+TmplW+SidW+GenW+2+$bits(ctr_mask_t)+TmplLenW+$bits(tick_t)+2+4-1:0] hit_data,
    input logic done_valid,
    input logic done_ready,
    input logic [TagW+8+8+64-1:0] done_data,
    input logic use_take,
    input logic use_free,
    input logic select_fire,
    input logic beat1_held,
    input logic retire_push,
    input logic retire_full,
    input logic hit_first,
    input logic hit_last,
    input logic hit_aside,
    input logic hit_refuse,
    input logic hit_named,
    input logic select_named,
    input logic [1:0] place_used,
    input logic vacate_used,
    input loc_t [1:0] place_loc,
    input loc_t vacate_loc,

    // Commands for the fire count and DISARM outcome checks
    input logic cmd_valid,
    input logic cmd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Whole command word and detail; only the opcode, ID, fires and the
    // DISARM fields are read
    input logic [AxiDataW-1:0] cmd_word0,
    input logic [63:0] done_detail,
    /* verilator lint_on UNUSEDSIGNAL */
    input trg_t hit_trg,
    input opcode_e done_opcode,
    input status_e done_status
);
  logic tick_open;

  // Track whether the hits of one tick are still going out
  always_ff @(posedge clk) begin
    if (rst) begin
      tick_open <= 1'b0;
    end else if (hit_valid && hit_ready && !hit_aside) begin
      tick_open <= !hit_last;
    end
  end

  // Handshakes the unit drives
  mz_hs_chk #(
      .Width($bits(hit_data)),
      .Name ("mz_trig hit")
  ) u_hit_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(hit_valid),
      .ready(hit_ready),
      .data (hit_data)
  );

  mz_hs_chk #(
      .Width($bits(done_data)),
      .Name ("mz_trig done")
  ) u_done_hs (
      .clk  (clk),
      .rst  (rst),
      .valid(done_valid),
      .ready(done_ready),
      .data (done_data)
  );

  // Nothing accepted or shown before the sweep ends
  a_no_tick_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !tick_ready)
  else $error("mz_trig: tick accepted before init_done");

  a_no_hit_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !hit_valid && !done_valid)
  else $error("mz_trig: output valid before init_done");

  // Ticks framed by tlast and held while the engine is disabled
  a_beat0_without_last :
  assert property (@(posedge clk) disable iff (rst) beat0_take |-> !tick_last)
  else $error("mz_trig: beat 0 with tlast looked up");

  a_tick_held_disabled :
  assert property (@(posedge clk) disable iff (rst) !ticks_enabled && !beat1_expected |-> !tick_ready)
  else $error("mz_trig: tick taken while CTRL.enable is 0");

  a_tready_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(tick_ready))
  else $error("mz_trig: tready unknown");

  // Updates take the cycles between ticks and share no write cycle
  a_update_read_alone :
  assert property (@(posedge clk) disable iff (rst) read_upd |-> !read_tick)
  else $error("mz_trig: update read in the cycle of a tick read");

  a_update_write_alone :
  assert property (@(posedge clk) disable iff (rst) (place_en != '0 || vacate_en) |-> !wb_valid)
  else $error("mz_trig: update write beside a reservation write-back");

  // Slots and fires out stay in bounds
  a_slots_bound :
  assert property (@(posedge clk) disable iff (rst) 32'(slots_used) <= HitSlots)
  else $error("mz_trig: hit slots overfilled");

  a_fire_out_room :
  assert property (@(posedge clk) disable iff (rst) use_take |-> use_free)
  else $error("mz_trig: hit taken with no entry free to track it");

  // The places are matched and copied a cycle before they are shown or written
  for (genvar p = 0; p < 2; p++) begin : g_place_steady
    a_place_steady :
    assert property (@(posedge clk) disable iff (rst) place_used[p] |-> place_loc[p] == $past(
        place_loc[p]
    ))
    else $error("mz_trig: update place changed in the cycle before it was used");
  end

  a_vacate_steady :
  assert property (@(posedge clk) disable iff (rst) vacate_used |-> vacate_loc == $past(vacate_loc))
  else $error("mz_trig: vacated place changed in the cycle before it was used");

  a_retire_room :
  assert property (@(posedge clk) disable iff (rst) retire_push |-> !retire_full)
  else $error("mz_trig: retirement queue overflow");

  a_first_opens_tick :
  assert property (@(posedge clk) disable iff (rst) hit_valid && !hit_aside |-> hit_first == !tick_open)
  else $error("mz_trig: tick_first out of step with tick_last");

  a_aside_refused :
  assert property (@(posedge clk) disable iff (rst) hit_valid && hit_aside |-> hit_refuse)
  else $error("mz_trig: hit sent beside the arming order without a refusal");

  a_select_has_beat1 :
  assert property (@(posedge clk) disable iff (rst) select_fire |-> beat1_held)
  else $error("mz_trig: select stage ran without beat 1");

  // Fires granted to every trigger ID and hits seen, checked at each hit.
  // Fires count when the command is taken, because a hit of a new arming can
  // leave before its DONE, and are given back when the command fails.
  localparam int unsigned CountW = 12;
  localparam int unsigned PendDepth = 8;
  localparam int unsigned PendCountW = $clog2(PendDepth + 1);
  localparam int unsigned PendIdxW = $clog2(PendDepth);

  typedef struct packed {
    opcode_e opcode;
    trg_t trg;
    logic [FiresW-1:0] fires;
  } pend_t;

  /* verilator lint_off UNUSEDSIGNAL */
  cmd_arm_w0_t cmd_arm;
  /* verilator lint_on UNUSEDSIGNAL */
  pend_t pend_q[PendDepth];
  logic [PendCountW-1:0] pend_count;
  logic [PendIdxW-1:0] pend_slot;
  pend_t pend_head;
  logic cmd_take;
  logic done_take;
  logic hit_take;
  logic arm_credit;
  logic arm_debit;
  logic [CountW-1:0] granted[CfgTriggers];
  logic [CountW-1:0] fired[CfgTriggers];
  logic [CfgTriggers-1:0] disarm_closed;
  logic [CountW-1:0] after_allowed[CfgTriggers];
  logic [CountW-1:0] after_fired[CfgTriggers];

  assign cmd_arm = cmd_arm_w0_t'(cmd_word0);
  assign cmd_take = cmd_valid && cmd_ready;
  assign done_take = done_valid && done_ready;
  assign hit_take = hit_valid && hit_ready;
  assign pend_head = pend_q[0];
  assign pend_slot = PendIdxW'((done_take && pend_count != '0) ? pend_count - 1'b1 : pend_count);
  assign arm_credit = cmd_take && (cmd_arm.opcode == OP_ARM || cmd_arm.opcode == OP_MODIFY) &&
      32'(cmd_arm.trg) < CfgTriggers;
  assign arm_debit = done_take && (pend_count != '0) &&
      (pend_head.opcode == OP_ARM || pend_head.opcode == OP_MODIFY) && done_status != ST_OK &&
      32'(pend_head.trg) < CfgTriggers;

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_count <= '0;
      disarm_closed <= '0;
      for (int t = 0; t < CfgTriggers; t++) begin
        granted[t] <= '0;
        fired[t] <= '0;
        after_allowed[t] <= '0;
        after_fired[t] <= '0;
      end
    end else begin
      pend_count <= pend_count + PendCountW'(cmd_take) - PendCountW'(done_take && pend_count != '0);
      if (done_take && pend_count != '0) begin
        if (pend_head.opcode == OP_DISARM && done_status == ST_OK &&
            32'(pend_head.trg) < CfgTriggers) begin
          disarm_closed[pend_head.trg] <= 1'b1;
          after_allowed[pend_head.trg] <= (done_detail[1:0] == 2'(DISARM_WON)) ? '0 :
              CountW'(done_detail[15:8]);
          after_fired[pend_head.trg] <= '0;
        end
        for (int i = 0; i < PendDepth - 1; i++) begin
          pend_q[i] <= pend_q[i+1];
        end
      end
      if (cmd_take && 32'(pend_count) < PendDepth) begin
        pend_q[pend_slot] <= '{opcode: cmd_arm.opcode, trg: cmd_arm.trg, fires: cmd_arm.fires};
      end
      if (arm_credit) begin
        disarm_closed[cmd_arm.trg] <= 1'b0;
      end

      // Credit and give back in one step when both name the same ID
      if (arm_credit && arm_debit && cmd_arm.trg == pend_head.trg) begin
        granted[cmd_arm.trg] <= granted[cmd_arm.trg] + CountW'(cmd_arm.fires) -
            CountW'(pend_head.fires);
      end else begin
        if (arm_credit) begin
          granted[cmd_arm.trg] <= granted[cmd_arm.trg] + CountW'(cmd_arm.fires);
        end
        if (arm_debit) begin
          granted[pend_head.trg] <= granted[pend_head.trg] - CountW'(pend_head.fires);
        end
      end
      if (hit_take && 32'(hit_trg) < CfgTriggers) begin
        fired[hit_trg] <= fired[hit_trg] + 1'b1;
        if (disarm_closed[hit_trg]) begin
          after_fired[hit_trg] <= after_fired[hit_trg] + 1'b1;
        end
      end
    end
  end

  // A trigger fires no more than it was armed for
  a_fires_bound :
  assert property (@(posedge clk) disable iff (rst) hit_take |-> fired[hit_trg] < granted[hit_trg])
  else $error("mz_trig: trigger %0d fired more often than armed", hit_trg);

  // After a DISARM completes only the fires it reported outstanding come
  a_disarm_clean :
  assert property (@(posedge clk) disable iff (rst)
    hit_take && disarm_closed[hit_trg] |-> after_fired[hit_trg] < after_allowed[hit_trg])
  else $error("mz_trig: trigger %0d fired after a DISARM that reported it done", hit_trg);

  a_done_for_command :
  assert property (@(posedge clk) disable iff (rst)
    done_valid |-> pend_count != '0 && done_opcode == pend_head.opcode)
  else $error("mz_trig: completion without a matching command");

  a_pend_bound :
  assert property (@(posedge clk) disable iff (rst) 32'(pend_count) <= PendDepth)
  else $error("mz_trig: more commands open than expected");

  // Coverage of the races the design resolves
  c_tick_held :
  cover property (@(posedge clk) disable iff (rst) tick_valid && !tick_ready);
  c_update_after_tick :
  cover property (@(posedge clk) disable iff (rst) beat0_take ##2 read_upd);
  c_tick_sees_update :
  cover property (@(posedge clk) disable iff (rst) read_tick && fwd_bank);

  // The session set names every hit from the cycle after its select stage to its
  // handshake with the session table
  a_hit_session_named :
  assert property (@(posedge clk) disable iff (rst) hit_valid |-> hit_named)
  else $error("mz_trig: hit on the session table of a session missing from the session set");

  a_select_session_named :
  assert property (@(posedge clk) disable iff (rst) select_fire |=> select_named)
  else $error("mz_trig: hit of the select stage missing from the session set a cycle later");
endmodule

bind mz_trig mz_trig_chk u_mz_trig_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .tick_valid(tick.tvalid),
    .tick_ready(tick.tready),
    .tick_last(tick.tlast),
    .beat1_expected(beat1_expected),
    .ticks_enabled(ticks_enabled),
    .beat0_take(beat0_take),
    .read_tick(read_tick),
    .read_upd(read_upd),
    .fwd_bank(fwd_bank),
    .place_en(place_en),
    .vacate_en(vacate_en),
    .wb_valid(wb_valid),
    .slots_used(slots_used),
    .hit_valid(hit.valid),
    .hit_ready(hit.ready),
    .hit_data({
      hit.trg,
      hit.tmpl,
      hit.sid,
      hit.gen,
      hit.spec,
      hit.tick_first,
      hit.ctr_mask,
      hit.tmpl_len,
      hit.tick,
      hit.tick_last,
      hit.refuse,
      hit.reason
    }),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done_data({done.tag, done.opcode, done.status, done.detail}),
    .use_take(out_take),
    .use_free(u_use.insert_onehot != '0),
    .select_fire(select_fire),
    .beat1_held(beat1_held),
    .retire_push(retire_push_q),
    .retire_full(retire_full),
    .hit_first(hit.tick_first),
    .hit_last(hit.tick_last),
    .hit_aside(u_order.out_aside),
    .hit_refuse(hit.refuse),
    .hit_named(hit.busy[$clog2(CfgSessions)'(hit.sid)]),
    .select_named((hit.busy & u_order.in_sessions_q) == u_order.in_sessions_q),
    .place_used(place_en | ((fwd_bank || fwd_cam) ? fwd_place : 2'b00)),
    .vacate_used((fwd_bank || fwd_cam) && fwd_vacate),
    .place_loc(place_loc),
    .vacate_loc(vacate_loc),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_word0(cmd.words[0]),
    .done_detail(done.detail),
    .hit_trg(hit.trg),
    .done_opcode(done.opcode),
    .done_status(done.status)
);
