// Hit slots and arming-order selection

module mz_trig_order
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,

    // Hits of one tick from the select stage
    input logic in_valid,
    input logic [Cands-1:0] in_hit,
    input logic [Cands-1:0] in_last_fire,
    input hit_rec_t [Cands-1:0] in_rec,
    input logic [Groups-1:0][GroupSize-1:0][GroupSize-1:0] in_beats,
    input tick_t in_tick,
    output logic [SlotW:0] slots_used,

    // Oldest hit out
    input logic out_room,
    input logic out_take,
    output logic out_valid,
    output logic out_fresh,
    output hit_rec_t out_rec,
    output tick_t out_tick,
    output logic out_first,
    output logic out_last,

    // Sessions with a hit in a slot or in the output register
    output logic [CfgSessions-1:0] busy_sessions,

    // Hits of one trigger still inside the unit
    input trg_t query_trg,
    output logic [HitSlots*Cands:0] query_match
);
  hit_rec_t [HitSlots-1:0][Cands-1:0] slot_rec;
  logic [HitSlots-1:0][Groups-1:0][GroupSize-1:0][GroupSize-1:0] slot_beats;
  tick_t [HitSlots-1:0] slot_tick;
  logic [HitSlots-1:0][Cands-1:0] slot_rem;
  logic [HitSlots-1:0][CandW:0] slot_left;
  logic [CandW:0] in_count;
  logic head_last;
  logic [HitSlots-1:0] slot_valid;
  logic [HitSlots-1:0] slot_started;
  logic [HitSlots-1:0][CfgSessions-1:0] slot_sessions;
  logic [CfgSessions-1:0] in_sessions;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CfgSessions-1:0] in_sessions_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SlotW-1:0] head;
  logic [SlotW-1:0] tail;

  logic write_slot;
  logic [SlotW-1:0] head_next;

  // Stage-1 sources: the head slot, and the slot behind it
  logic cur_src_valid;
  logic [SlotW-1:0] cur_src_slot;
  logic [Cands-1:0] cur_rem;
  logic [Groups-1:0][GroupSize-1:0][GroupSize-1:0] cur_beats;
  hit_rec_t [Cands-1:0] cur_recs;
  logic next_src_valid;
  logic [Cands-1:0] next_rem;
  logic [Groups-1:0][GroupSize-1:0][GroupSize-1:0] next_beats;
  hit_rec_t [Cands-1:0] next_recs;
  hit_rec_t [Cands-1:0] in_recs;

  // Stage-1 results, oldest and second oldest hit of each group
  logic [Groups-1:0][GroupSize-1:0] cur_win;
  logic [Groups-1:0] cur_any;
  hit_rec_t [Groups-1:0] cur_rec;
  logic [Groups-1:0][GroupSize-1:0] cur_run;
  logic [Groups-1:0] cur_run_any;
  hit_rec_t [Groups-1:0] cur_run_rec;
  logic [Groups-1:0][GroupSize-1:0] next_win;
  logic [Groups-1:0] next_any;
  hit_rec_t [Groups-1:0] next_rec;

  // Stage-1 registers
  logic c_valid;
  logic [SlotW-1:0] c_slot;
  logic [Groups-1:0][GroupSize-1:0] c_win;
  logic [Groups-1:0] c_any;
  hit_rec_t [Groups-1:0] c_rec;
  logic [Groups-1:0][GroupSize-1:0] c_run;
  logic [Groups-1:0] c_run_any;
  hit_rec_t [Groups-1:0] c_run_rec;
  logic n_valid;
  logic [Groups-1:0][GroupSize-1:0] n_win;
  logic [Groups-1:0] n_any;
  hit_rec_t [Groups-1:0] n_rec;

  // Fire of the last cycle, which the stage-1 registers do not yet show
  logic fired_q;
  logic [SlotW-1:0] fired_slot_q;
  logic [Groups-1:0] fired_group_q;
  logic fired_empty_q;

  // Stage 2
  logic cur_fired;
  logic cur_live;
  logic sel_valid;
  logic [Groups-1:0][GroupSize-1:0] sel_win;
  logic [Groups-1:0] sel_any;
  hit_rec_t [Groups-1:0] sel_rec;
  logic sel2_fire;
  stamp_t [Groups-1:0] group_stamp;
  logic [Groups-1:0] global_win;
  logic [Cands-1:0] win_onehot;
  hit_rec_t win_rec;
  logic [Cands-1:0] rem_after;

  function automatic logic [SlotW-1:0] slot_inc(input logic [SlotW-1:0] index);
    return (index == SlotW'(HitSlots - 1)) ? '0 : index + 1'b1;
  endfunction

  assign write_slot = in_valid && (in_hit != '0);
  assign head_next  = slot_inc(head);

  // Count the hits of each slot, so that its last fire is known from a
  // register and not from the hits left after the pick
  always_comb begin
    in_count = '0;
    for (int i = 0; i < Cands; i++) begin
      in_count = in_count + (CandW + 1)'(in_hit[i]);
    end
  end

  assign head_last = slot_left[head] == (CandW + 1)'(1);

  always_comb begin
    for (int i = 0; i < Cands; i++) begin
      in_recs[i] = in_rec[i];
      in_recs[i].last_fire = in_last_fire[i];
    end
  end

  // Pick the stage-1 sources on the slot state alone, so the hit vector
  // steers no wide mux. A tick entering now is the head when no slot waits,
  // and the slot behind the head when one does.
  always_comb begin
    cur_src_valid = slot_valid[head];
    cur_src_slot = head;
    cur_rem = slot_rem[head];
    cur_beats = slot_beats[head];
    cur_recs = slot_rec[head];
    if (!slot_valid[head]) begin
      cur_src_valid = write_slot;
      cur_src_slot = tail;
      cur_rem = in_hit;
      cur_beats = in_beats;
      cur_recs = in_recs;
    end
    next_src_valid = slot_valid[head_next];
    next_rem = slot_rem[head_next];
    next_beats = slot_beats[head_next];
    next_recs = slot_rec[head_next];
    if (!slot_valid[head_next]) begin
      next_src_valid = slot_valid[head] && write_slot;
      next_rem = in_hit;
      next_beats = in_beats;
      next_recs = in_recs;
    end
  end

  // Find the oldest and the second oldest hit of each group. The stamps of
  // a group are in a strict order, so the second oldest is beaten once.
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      cur_rec[g] = '0;
      cur_run_rec[g] = '0;
      next_rec[g] = '0;
      for (int a = 0; a < GroupSize; a++) begin
        logic cur_beaten;
        logic cur_twice;
        logic next_beaten;
        cur_beaten = 1'b0;
        cur_twice = 1'b0;
        next_beaten = 1'b0;
        cur_win[g][a] = 1'b0;
        cur_run[g][a] = 1'b0;
        next_win[g][a] = 1'b0;
        if (g * GroupSize + a < Cands) begin
          for (int b = 0; b < GroupSize; b++) begin
            if (b != a && g * GroupSize + b < Cands) begin
              if (cur_rem[g*GroupSize+b] && cur_beats[g][b][a]) begin
                cur_twice  = cur_beaten;
                cur_beaten = 1'b1;
              end
              next_beaten = next_beaten || (next_rem[g*GroupSize+b] && next_beats[g][b][a]);
            end
          end
          cur_win[g][a]  = cur_rem[g*GroupSize+a] && !cur_beaten;
          cur_run[g][a]  = cur_rem[g*GroupSize+a] && cur_beaten && !cur_twice;
          next_win[g][a] = next_rem[g*GroupSize+a] && !next_beaten;
          if (cur_win[g][a]) begin
            cur_rec[g] = cur_rec[g] | cur_recs[g*GroupSize+a];
          end
          if (cur_run[g][a]) begin
            cur_run_rec[g] = cur_run_rec[g] | cur_recs[g*GroupSize+a];
          end
          if (next_win[g][a]) begin
            next_rec[g] = next_rec[g] | next_recs[g*GroupSize+a];
          end
        end
      end
      cur_any[g] = cur_win[g] != '0;
      cur_run_any[g] = cur_run[g] != '0;
      next_any[g] = next_win[g] != '0;
    end
  end

  // Stage-1 registers, loaded in every cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      c_valid <= 1'b0;
      n_valid <= 1'b0;
    end else begin
      c_valid <= cur_src_valid;
      n_valid <= next_src_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_slot <= cur_src_slot;
    c_win <= cur_win;
    c_any <= cur_any;
    c_rec <= cur_rec;
    c_run <= cur_run;
    c_run_any <= cur_run_any;
    c_run_rec <= cur_run_rec;
    n_win <= next_win;
    n_any <= next_any;
    n_rec <= next_rec;
  end

  // Take the fire of the last cycle out of the head slot's winners. When it
  // emptied that slot, the slot behind it, which no fire has touched yet, is
  // the new head.
  assign cur_fired = fired_q && (fired_slot_q == c_slot);
  assign cur_live  = c_valid && !(cur_fired && fired_empty_q);
  assign sel_valid = cur_live || n_valid;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      if (!cur_live) begin
        sel_win[g] = n_win[g];
        sel_any[g] = n_any[g] && n_valid;
        sel_rec[g] = n_rec[g];
      end else if (cur_fired && fired_group_q[g]) begin
        sel_win[g] = c_run[g];
        sel_any[g] = c_run_any[g];
        sel_rec[g] = c_run_rec[g];
      end else begin
        sel_win[g] = c_win[g];
        sel_any[g] = c_any[g];
        sel_rec[g] = c_rec[g];
      end
    end
  end

  // Compare the group winners
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_stamp[g] = sel_rec[g].stamp;
    end
    for (int g = 0; g < Groups; g++) begin
      logic beaten;
      beaten = 1'b0;
      for (int h = 0; h < Groups; h++) begin
        if (h < g) begin
          beaten = beaten || (sel_any[h] && !stamp_before(group_stamp[g], group_stamp[h]));
        end else if (h > g) begin
          beaten = beaten || (sel_any[h] && stamp_before(group_stamp[h], group_stamp[g]));
        end
      end
      global_win[g] = sel_any[g] && !beaten;
    end
    win_onehot = '0;
    win_rec = '0;
    for (int g = 0; g < Groups; g++) begin
      if (global_win[g]) begin
        win_rec = win_rec | sel_rec[g];
      end
      for (int a = 0; a < GroupSize; a++) begin
        if (g * GroupSize + a < Cands && global_win[g] && sel_win[g][a]) begin
          win_onehot[g*GroupSize+a] = 1'b1;
        end
      end
    end
    rem_after = slot_rem[head] & ~win_onehot;
  end

  // A fire always takes from the head slot
  assign sel2_fire = sel_valid && (!out_valid || out_take) && out_room;

  always_ff @(posedge clk) begin
    if (rst) begin
      fired_q <= 1'b0;
    end else begin
      fired_q <= sel2_fire;
    end
  end

  always_ff @(posedge clk) begin
    fired_slot_q  <= head;
    fired_group_q <= global_win;
    fired_empty_q <= head_last;
  end

  // Sessions of a tick's hits, kept until its slot empties
  always_comb begin
    in_sessions = '0;
    for (int i = 0; i < Cands; i++) begin
      if (in_hit[i]) begin
        in_sessions = in_sessions | (CfgSessions'(1) << in_rec[i].sid);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_slot) begin
      slot_sessions[tail] <= in_sessions;
    end
    in_sessions_q <= in_valid ? in_sessions : '0;
  end

  always_comb begin
    busy_sessions = '0;
    for (int s = 0; s < HitSlots; s++) begin
      if (slot_valid[s]) begin
        busy_sessions = busy_sessions | slot_sessions[s];
      end
    end
    if (out_valid) begin
      busy_sessions = busy_sessions | (CfgSessions'(1) << out_rec.sid);
    end
  end

  // Slot bookkeeping
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      if (write_slot) begin
        slot_valid[tail] <= 1'b1;
        tail <= slot_inc(tail);
      end
      if (sel2_fire && head_last) begin
        slot_valid[head] <= 1'b0;
        head <= head_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_slot) begin
      slot_tick[tail] <= in_tick;
      slot_beats[tail] <= in_beats;
      slot_rem[tail] <= in_hit;
      slot_left[tail] <= in_count;
      slot_started[tail] <= 1'b0;
      for (int i = 0; i < Cands; i++) begin
        slot_rec[tail][i] <= in_rec[i];
        slot_rec[tail][i].last_fire <= in_last_fire[i];
      end
    end
    if (sel2_fire) begin
      slot_rem[head] <= rem_after;
      slot_left[head] <= slot_left[head] - 1'b1;
      slot_started[head] <= 1'b1;
    end
  end

  always_comb begin
    slots_used = '0;
    for (int s = 0; s < HitSlots; s++) begin
      slots_used = slots_used + (SlotW + 1)'(slot_valid[s]);
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_fresh <= 1'b0;
    end else begin
      out_fresh <= sel2_fire;
      if (sel2_fire) begin
        out_valid <= 1'b1;
      end else if (out_take) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel2_fire) begin
      out_rec   <= win_rec;
      out_tick  <= slot_tick[head];
      out_first <= !slot_started[head];
      out_last  <= head_last;
    end
  end

  // Mark the waiting hits of one trigger
  always_comb begin
    query_match[HitSlots*Cands] = out_valid && (out_rec.trg == query_trg);
    for (int s = 0; s < HitSlots; s++) begin
      for (int i = 0; i < Cands; i++) begin
        query_match[s*Cands+i] = slot_valid[s] && slot_rem[s][i] && (slot_rec[s][i].trg == query_trg);
      end
    end
  end

endmodule
