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
    input logic [Cands-1:0] in_aside,
    input aside_e [Cands-1:0] in_aside_reason,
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
    output logic out_aside,
    output aside_e out_aside_reason,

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
  logic [HitSlots-1:0][Cands-1:0] slot_aside;
  aside_e [HitSlots-1:0][Cands-1:0] slot_aside_reason;
  logic [HitSlots-1:0] slot_valid;
  logic [HitSlots-1:0] slot_open;
  logic [HitSlots-1:0] slot_started;
  logic [HitSlots-1:0][CfgSessions-1:0] slot_sessions;
  logic [CfgSessions-1:0] in_sessions;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CfgSessions-1:0] in_sessions_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SlotW-1:0] head;
  logic [SlotW-1:0] tail;
  logic [SlotW-1:0] oldest;
  logic [SlotW:0] ahead_count;

  logic write_slot;
  logic in_ordered;
  logic head_skip;
  logic head_done;
  logic slot_free;

  logic sel_load;
  logic sel_bypass;
  logic [SlotW-1:0] sel_slot_next;
  logic [Cands-1:0] sel_rem;
  logic [Groups-1:0][GroupSize-1:0][GroupSize-1:0] sel_beats;
  logic [Groups-1:0][GroupSize-1:0] group_win;
  logic [Groups-1:0] group_any;

  logic sel1_valid;
  logic [SlotW-1:0] sel1_slot;
  logic [Groups-1:0][GroupSize-1:0] sel1_win;
  logic [Groups-1:0] sel1_any;

  logic sel2_fire;
  stamp_t [Groups-1:0] group_stamp;
  logic [Groups-1:0] global_win;
  logic [Cands-1:0] win_onehot;
  hit_rec_t win_rec;
  hit_rec_t [Cands-1:0] sel_rec;
  hit_rec_t [Groups-1:0] group_rec;
  hit_rec_t [Groups-1:0] sel1_rec;
  logic [Cands-1:0] rem_after;

  logic aside_fire;
  logic aside_any;
  logic pick_valid;
  logic [SlotW-1:0] pick_slot;
  logic [Cands-1:0] pick_onehot;
  logic [SlotW-1:0] aside_slot;
  logic [Cands-1:0] aside_onehot;
  logic [HitSlots-1:0][Cands-1:0] slot_lowest;
  hit_rec_t aside_rec;
  aside_e aside_code;

  function automatic logic [SlotW-1:0] slot_inc(input logic [SlotW-1:0] index);
    return (index == SlotW'(HitSlots - 1)) ? '0 : index + 1'b1;
  endfunction

  assign in_ordered = in_hit != '0;
  assign write_slot = in_valid && (in_ordered || in_aside != '0);

  // Choose stage-1 input, the new tick directly when no slot waits for the
  // order. The input is chosen on the slot state alone, so the hit vector
  // steers no wide mux.
  always_comb begin
    sel_bypass = ahead_count == '0;
    sel_load = (in_valid && sel_bypass) || (!sel1_valid && !sel_bypass && slot_open[head]);
    sel_slot_next = head;
    sel_rem = slot_rem[head];
    sel_beats = slot_beats[head];
    sel_rec = slot_rec[head];
    if (sel_bypass) begin
      sel_slot_next = tail;
      sel_rem = in_hit;
      sel_beats = in_beats;
      for (int i = 0; i < Cands; i++) begin
        sel_rec[i] = in_rec[i];
        sel_rec[i].last_fire = in_last_fire[i];
      end
    end
  end

  // Step over a tick whose hits were all refused at the compare
  assign head_skip = !sel1_valid && !sel_bypass && !slot_open[head];

  // Find the oldest hit of each group
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      for (int a = 0; a < GroupSize; a++) begin
        logic beaten;
        beaten = 1'b0;
        if (g * GroupSize + a < Cands) begin
          for (int b = 0; b < GroupSize; b++) begin
            if (b != a && g * GroupSize + b < Cands) begin
              beaten = beaten || (sel_rem[g*GroupSize+b] && sel_beats[g][b][a]);
            end
          end
          group_win[g][a] = sel_rem[g*GroupSize+a] && !beaten;
        end else begin
          group_win[g][a] = 1'b0;
        end
      end
      group_any[g] = group_win[g] != '0;
    end
  end

  // Carry each group winner's record into stage 2
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_rec[g] = '0;
      for (int a = 0; a < GroupSize; a++) begin
        if (g * GroupSize + a < Cands && group_win[g][a]) begin
          group_rec[g] = group_rec[g] | sel_rec[g*GroupSize+a];
        end
      end
    end
  end

  // Compare the group winners
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_stamp[g] = sel1_rec[g].stamp;
    end
    for (int g = 0; g < Groups; g++) begin
      logic beaten;
      beaten = 1'b0;
      for (int h = 0; h < Groups; h++) begin
        if (h < g) begin
          beaten = beaten || (sel1_any[h] && !stamp_before(group_stamp[g], group_stamp[h]));
        end else if (h > g) begin
          beaten = beaten || (sel1_any[h] && stamp_before(group_stamp[h], group_stamp[g]));
        end
      end
      global_win[g] = sel1_any[g] && !beaten;
    end
    win_onehot = '0;
    win_rec = '0;
    for (int g = 0; g < Groups; g++) begin
      if (global_win[g]) begin
        win_rec = win_rec | sel1_rec[g];
      end
      for (int a = 0; a < GroupSize; a++) begin
        if (g * GroupSize + a < Cands && global_win[g] && sel1_win[g][a]) begin
          win_onehot[g*GroupSize+a] = 1'b1;
        end
      end
    end
    rem_after = slot_rem[sel1_slot] & ~win_onehot;
  end

  assign sel2_fire = sel1_valid && (!out_valid || out_take) && out_room;
  assign head_done = sel2_fire && rem_after == '0;

  // Stage registers
  always_ff @(posedge clk) begin
    if (rst) begin
      sel1_valid <= 1'b0;
    end else if (sel_load) begin
      sel1_valid <= sel_bypass ? in_ordered : 1'b1;
    end else if (sel2_fire) begin
      sel1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_load) begin
      sel1_slot <= sel_slot_next;
      sel1_win  <= group_win;
      sel1_any  <= group_any;
      sel1_rec  <= group_rec;
    end
  end

  // Pick a hit refused at the compare, from the oldest slot that holds one, a
  // cycle ahead of its send. The pick is not renewed in the cycle of a send, so
  // refused hits leave at most every other cycle.
  always_comb begin
    for (int s = 0; s < HitSlots; s++) begin
      slot_lowest[s] = slot_aside[s] & (~slot_aside[s] + 1'b1);
    end
    aside_any  = 1'b0;
    aside_slot = oldest;
    for (int k = HitSlots - 1; k >= 0; k--) begin
      logic [SlotW-1:0] index;
      index = oldest + SlotW'(k);
      if (slot_valid[index] && slot_aside[index] != '0) begin
        aside_any  = 1'b1;
        aside_slot = index;
      end
    end
    aside_onehot = slot_lowest[aside_slot];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= aside_any && !aside_fire;
    end
    pick_slot   <= aside_slot;
    pick_onehot <= aside_onehot;
  end

  always_comb begin
    aside_rec  = '0;
    aside_code = ASIDE_SESSION;
    for (int i = 0; i < Cands; i++) begin
      if (pick_onehot[i]) begin
        aside_rec  = aside_rec | slot_rec[pick_slot][i];
        aside_code = aside_e'(aside_code | slot_aside_reason[pick_slot][i]);
      end
    end
  end

  assign aside_fire = pick_valid && !sel1_valid && (!out_valid || out_take) && out_room;

  // Sessions of a tick's ordered hits, kept until its slot empties
  always_comb begin
    in_sessions = '0;
    for (int i = 0; i < Cands; i++) begin
      if (in_hit[i]) begin
        in_sessions = in_sessions | (CfgSessions'(1) << in_rec[i].sid);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      slot_sessions[tail] <= in_sessions;
    end
    in_sessions_q <= in_valid ? in_sessions : '0;
  end

  always_comb begin
    busy_sessions = '0;
    for (int s = 0; s < HitSlots; s++) begin
      if (slot_open[s]) begin
        busy_sessions = busy_sessions | slot_sessions[s];
      end
    end
    if (out_valid) begin
      busy_sessions = busy_sessions | (CfgSessions'(1) << out_rec.sid);
    end
  end

  // Free the oldest slot once its ordered hits have left and the head has
  // passed it, and its refused hits have left
  assign slot_free = slot_valid[oldest] && !slot_open[oldest] && slot_aside[oldest] == '0 &&
      (oldest != head || ahead_count == '0);

  // Slot bookkeeping
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= '0;
      slot_open <= '0;
      head <= '0;
      tail <= '0;
      oldest <= '0;
      ahead_count <= '0;
    end else begin
      if (slot_free) begin
        slot_valid[oldest] <= 1'b0;
        oldest <= slot_inc(oldest);
      end
      if (write_slot) begin
        slot_valid[tail] <= 1'b1;
        slot_open[tail] <= in_ordered;
        tail <= slot_inc(tail);
      end
      if (head_done) begin
        slot_open[sel1_slot] <= 1'b0;
      end
      // A tick refused whole is passed over at once when nothing waits
      // ahead of it, and stepped over by the head otherwise
      if (write_slot && sel_bypass && !in_ordered) begin
        head <= slot_inc(tail);
      end else if (head_done || head_skip) begin
        head <= slot_inc(head);
      end
      ahead_count <= ahead_count + (SlotW + 1)'(write_slot && (!sel_bypass || in_ordered)) -
          (SlotW + 1)'(head_done || head_skip);
    end
  end

  // Write every selected tick into the tail slot, hits or not, so that the
  // wide test for any hit only sets the valid bit. The tail slot is always
  // free when a tick is selected, because the tick port counts the ticks in
  // flight against the free slots.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      slot_tick[tail] <= in_tick;
      slot_beats[tail] <= in_beats;
      slot_rem[tail] <= in_hit;
      slot_aside[tail] <= in_aside;
      slot_aside_reason[tail] <= in_aside_reason;
      slot_started[tail] <= 1'b0;
      for (int i = 0; i < Cands; i++) begin
        slot_rec[tail][i] <= in_rec[i];
        slot_rec[tail][i].last_fire <= in_last_fire[i];
      end
    end
    if (sel2_fire) begin
      slot_rem[sel1_slot] <= rem_after;
      slot_started[sel1_slot] <= 1'b1;
    end
    if (aside_fire) begin
      slot_aside[pick_slot] <= slot_aside[pick_slot] & ~pick_onehot;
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
      out_aside <= 1'b0;
    end else begin
      out_fresh <= sel2_fire;
      if (sel2_fire) begin
        out_aside <= 1'b0;
      end else if (aside_fire) begin
        out_aside <= 1'b1;
      end
      if (sel2_fire || aside_fire) begin
        out_valid <= 1'b1;
      end else if (out_take) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel2_fire) begin
      out_rec   <= win_rec;
      out_tick  <= slot_tick[sel1_slot];
      out_first <= !slot_started[sel1_slot];
      out_last  <= rem_after == '0;
    end else if (aside_fire) begin
      out_rec <= aside_rec;
      out_tick <= slot_tick[pick_slot];
      out_first <= 1'b0;
      out_last <= 1'b0;
      out_aside_reason <= aside_code;
    end
  end

  // Mark the waiting hits of one trigger
  always_comb begin
    query_match[HitSlots*Cands] = out_valid && (out_rec.trg == query_trg);
    for (int s = 0; s < HitSlots; s++) begin
      for (int i = 0; i < Cands; i++) begin
        query_match[s*Cands+i] = slot_valid[s] && (slot_rem[s][i] || slot_aside[s][i]) &&
            (slot_rec[s][i].trg == query_trg);
      end
    end
  end

endmodule
