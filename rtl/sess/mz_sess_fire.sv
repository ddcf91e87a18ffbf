// Fire admission and fire pool

module mz_sess_fire
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    mz_hit_if.dst hit,
    input logic [15:0] wait_limit,

    input sess_state_e state[CfgSessions],
    input gen_t gen[CfgSessions],
    input logic [CfgSessions-1:0] msg_started,
    input logic [CfgSessions-1:0] msg_window,
    // Sessions whose fires wait behind their own message, until its last segment
    // has left
    input logic [CfgSessions-1:0] msg_held,
    // Session can take a fire now
    input logic [CfgSessions-1:0] fire_go,
    // Sessions whose issued record lags this cycle
    input logic [CfgSessions-1:0] pend,
    // Sessions with a job in the scheduler or an open frame ahead
    input logic [CfgSessions-1:0] pipe_busy,
    input logic [CfgSessions-1:0] lead_valid,

    // TLS sessions and the precompute slot of their next record
    input logic [CfgSessions-1:0] sess_tls,
    input logic [CfgSessions-1:0] rec_slot,
    input logic [2*CfgTemplates-1:0] slot_ready,

    // Records given away, and keystream slots rebuilt
    input logic rec_give,
    input sid_t rec_give_sid,
    input rec_t rec_give_rec,
    input logic ks_built,
    input sid_t ks_built_sid,
    input logic ks_built_slot,
    input rec_t ks_built_rec,

    // Prepare IDs left for the next fire, and the ID of a hit prepared as it
    // entered
    input logic prep_early_ok,
    input prep_id_t prep_early_id,
    input logic prep_pair_ok,
    output logic prep_hit,
    output logic prep_fire_may,
    output sid_t prep_taken_sid,
    output tmpl_t prep_taken_tmpl,
    output tick_t prep_taken_tick,
    input logic prep_spec_valid,
    input prep_id_t prep_spec_id,

    // Oldest ready fire to the builder
    output logic fire_valid,
    output job_req_t fire_req,
    input logic fire_take,

    // Refusals: one from the hit, one from the pool
    input logic refuse_room,
    output logic hit_ref_valid,
    output refusal_t hit_ref,
    output logic pool_ref_valid,
    output refusal_t pool_ref,
    input logic pool_ref_ready,

    // Sessions with a hit in the skid register, registered on entry or waiting
    // in the pool
    output logic [CfgSessions-1:0] fire_sessions,
    // The same with the fires taken before their message's last segment has left
    output logic [CfgSessions-1:0] pool_sessions
);
  typedef struct packed {
    trg_t trg;
    tmpl_t tmpl;
    sid_t sid;
    gen_t gen;
    spec_e spec;
    ctr_mask_t ctr_mask;
    logic [TmplLenW-1:0] tmpl_len;
    tick_t tick;
    logic tick_first;
  } pool_entry_t;

  localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1;
  // Record bits 1 to WantW of the record that clears a stale mark
  localparam int unsigned WantW = 4;

  pool_entry_t entry[FirePoolDepth];
  pool_entry_t hit_entry;
  logic hit_valid;
  logic [CfgSessions-1:0] hit_session;
  logic [CfgSessions-1:0] session_live;
  logic hit_refuse;
  refuse_reason_e hit_reason;
  logic [15:0] limit;
  logic [FirePoolDepth-1:0] late;
  logic [FirePoolDepth-1:0] valid;
  // Places of held fires that the scheduler took while their message's last segment
  // was on the wire, kept until it has left
  logic [FirePoolDepth-1:0] gone;
  logic [FirePoolDepth-1:0] waiting;
  logic [AgeW-1:0] age[FirePoolDepth];
  logic [FirePoolDepth-1:0][FirePoolDepth-1:0] older;
  logic [FirePoolDepth-1:0][FirePoolDepth-1:0] same_session;
  logic [FirePoolDepth-1:0] behind;
  // mate[j][i]: entry j is an earlier hit of the tick of entry i
  logic [FirePoolDepth-1:0][FirePoolDepth-1:0] mate;
  logic [FirePoolDepth-1:0] tick_open;
  logic [FirePoolDepth-1:0] barred;
  logic [FirePoolDepth-1:0] blocking;
  logic [FirePoolDepth-1:0] entry_held;
  logic [FirePoolDepth-1:0] early_kind;

  logic [FirePoolDepth-1:0] ready;
  logic [FirePoolDepth-1:0] doomed;
  logic [FirePoolDepth-1:0] doomed_now;
  logic [FirePoolDepth-1:0] doomed_q;
  logic [FirePoolDepth-1:0] doom_stale;
  logic [FirePoolDepth-1:0] doom_gone;
  logic [FirePoolDepth-1:0] doom_session;
  logic [CfgSessions-1:0] entry_session[FirePoolDepth];
  logic [FirePoolDepth-1:0] blocked;
  logic pool_any;
  logic [FirePoolW-1:0] pool_pick;
  logic doom_any;
  logic [FirePoolW-1:0] doom_pick;
  logic free_any;
  logic [FirePoolW-1:0] free_pick;
  logic [FirePoolDepth-1:0] gone_free;
  logic [FirePoolW:0] same_sid;
  logic [FirePoolDepth-1:0] same_q;

  logic [CfgSessions-1:0][1:0] slot_stale;
  logic [CfgSessions-1:0][1:0][WantW-1:0] stale_want;
  logic [CfgSessions-1:0][1:0] stale_now;
  logic [CfgSessions-1:0] go_single;
  logic [FirePoolDepth-1:0] built_one;
  logic [FirePoolDepth-1:0] built_pair;
  logic [FirePoolDepth-1:0] one_now;
  logic [FirePoolDepth-1:0] pair_now;
  logic hit_one;
  logic hit_pair;
  logic hit_go;
  logic hit_accept;
  logic hit_stale;
  logic hit_window;
  logic hit_direct;
  logic hit_full;
  logic hit_push;
  logic hit_write;
  logic pool_pop;
  logic doom_pop;
  logic pool_room;
  logic hit_held;
  logic hit_barred;
  logic [FirePoolW:0] free_count;
  logic [FirePoolW:0] held_count;

  // Hold a hit in the skid register when it cannot enter. The ready is that
  // register alone, so no pool or refusal count reaches the trigger unit's take.
  logic skid_valid;
  pool_entry_t skid_entry;
  logic skid_refuse;
  refuse_reason_e skid_reason;
  logic enter_room;
  logic in_valid;
  logic in_take;
  pool_entry_t in_entry;
  logic in_refuse;
  refuse_reason_e in_reason;
  sid_t in_sid;
  tmpl_t in_tmpl;

  assign hit.ready  = !skid_valid;
  assign enter_room = refuse_room && pool_room;
  assign in_valid   = skid_valid || hit.valid;
  assign in_take    = in_valid && enter_room;
  assign in_sid     = in_entry.sid;
  assign in_tmpl    = in_entry.tmpl;

  always_comb begin
    in_entry  = skid_entry;
    in_refuse = skid_refuse;
    in_reason = skid_reason;
    if (!skid_valid) begin
      in_entry = '{
          trg: hit.trg,
          tmpl: hit.tmpl,
          sid: hit.sid,
          gen: hit.gen,
          spec: hit.spec,
          ctr_mask: hit.ctr_mask,
          tmpl_len: hit.tmpl_len,
          tick: hit.tick,
          tick_first: hit.tick_first
      };
      in_refuse = hit.refuse;
      in_reason = hit.reason;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= in_valid && !enter_room;
    end
    if (!skid_valid) begin
      skid_entry  <= in_entry;
      skid_refuse <= in_refuse;
      skid_reason <= in_reason;
    end
  end

  // Register the hit on entry. The refusal queue keeps room for it.
  always_ff @(posedge clk) begin
    if (rst) begin
      hit_valid <= 1'b0;
    end else begin
      hit_valid <= in_take;
    end
    hit_entry <= in_entry;
    hit_session <= CfgSessions'(1) << in_entry.sid;
    hit_refuse <= in_refuse;
    hit_reason <= in_reason;
    limit <= wait_limit;
  end

  // Mark a slot stale from the give of its record until the keystream buffer
  // reports the record two ahead in it. Until then the slot bits of the GHASH
  // unit may still describe the given record. A session that is not active
  // drops its marks, because its next install builds both records anew.
  // Host messages give records without waiting for their rebuilds, so the
  // report of an older rebuild or extension of the slot can arrive after a
  // later give. It is told apart by record bits 1 to WantW, which an older
  // report could only match 16 gives of that slot later, far more than fit in
  // the time from a rebuild's take to its last block.
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      for (int p = 0; p < 2; p++) begin
        stale_now[s][p] = slot_stale[s][p] ||
            (rec_give && (rec_give_sid == sid_t'(s)) && (rec_give_rec[0] == 1'(p)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_stale <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (state[s] != SESS_ACTIVE) begin
            slot_stale[s][p] <= 1'b0;
          end else if (rec_give && (rec_give_sid == sid_t'(s)) && (rec_give_rec[0] == 1'(p))) begin
            slot_stale[s][p] <= 1'b1;
          end else if (ks_built && (ks_built_sid == sid_t'(s)) && (ks_built_slot == 1'(p)) &&
                       (ks_built_rec[WantW:1] == stale_want[s][p])) begin
            slot_stale[s][p] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_give) begin
      stale_want[rec_give_sid][rec_give_rec[0]] <= rec_give_rec[WantW:1] + 1'b1;
    end
  end

  // Pick the template's two slot bits first, so that the late session terms only
  // meet them at the end of the judgement
  function automatic logic [1:0] slot_pair(input tmpl_t tmpl);
    return {slot_ready[{TmplIdxW'(tmpl), 1'b1}], slot_ready[{TmplIdxW'(tmpl), 1'b0}]};
  endfunction

  // Look the slots of the hit up on entry, unless its session's record is about to move
  always_ff @(posedge clk) begin
    {hit_one, hit_pair} <= judge_slots(slot_pair(in_tmpl), sess_tls[in_sid], rec_slot[in_sid],
                                       pend[in_sid], stale_now[in_sid]);
  end

  // Look the slots of the waiting fires up a cycle ahead. A fire entering the pool
  // counts as not built until its own lookup is in.
  always_comb begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      logic [1:0] stale;
      logic tls;
      logic odd;
      logic moving;
      stale = 2'b00;
      for (int s = 0; s < CfgSessions; s++) begin
        stale = stale | (entry_session[i][s] ? stale_now[s] : 2'b00);
      end
      tls = (entry_session[i] & sess_tls) != '0;
      odd = (entry_session[i] & rec_slot) != '0;
      moving = (entry_session[i] & pend) != '0;
      {one_now[i], pair_now[i]} = judge_slots(slot_pair(entry[i].tmpl), tls, odd, moving, stale);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      built_one[i]  <= one_now[i] && !(hit_write && free_pick == FirePoolW'(i));
      built_pair[i] <= pair_now[i] && !(hit_write && free_pick == FirePoolW'(i));
    end
  end

  // A session with a job in the scheduler or an undecided frame makes its next
  // fire a follower, which needs both slots
  assign go_single = fire_go & ~pipe_busy & ~lead_valid & ~pend;

  // Only the slot parity and the low bits of the two-ahead record are needed
  logic unused_rec;
  assign unused_rec = ^{
    rec_give_rec[RecW-1:WantW+1], ks_built_rec[RecW-1:WantW+1], ks_built_rec[0]
  };

  // Find the entries to refuse a cycle ahead. Readiness needs no doom flag in time,
  // because the session state and messages it covers also stop fire_go. Only a message
  // that the peer window holds refuses its fires, and one that waits for ring room or a
  // descriptor keeps them waiting.
  always_comb begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      blocked[i] = msg_started[entry[i].sid] && msg_window[entry[i].sid];
      doom_session[i] = state[entry[i].sid] != SESS_ACTIVE || gen[entry[i].sid] != entry[i].gen;
      doomed_now[i] = !gone[i] && (doom_session[i] || late[i] || blocked[i]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      doomed_q[i] <= doomed_now[i] && !(hit_write && free_pick == FirePoolW'(i)) &&
          !(pool_pop && pool_pick == FirePoolW'(i)) && !(doom_pop && doom_pick == FirePoolW'(i));
      doom_gone[i] <= doom_session[i];
      doom_stale[i] <= !doom_session[i] && late[i];
    end
  end

  always_comb begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      entry_held[i] = (entry_session[i] & msg_held) != '0;
      gone_free[i]  = gone[i] && !entry_held[i];
    end
  end

  // Register which entries are prepared as they are taken. A fire with spec = none is,
  // only behind its message, where it is taken before the port frees. The bit is a
  // cycle old, and a fresh entry is not built before it is current.
  always_ff @(posedge clk) begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      early_kind[i] <= entry[i].spec == SPEC_HEADER || entry_held[i];
    end
  end

  assign waiting = valid & ~gone;

  // Register the entries that hold back the later hits of their tick: valid in the
  // next cycle, not held behind a message and not about to be refused. The order
  // across sessions then reads flops only. The held, late and doom bits are a cycle
  // old. A stale late or doom bit holds a later hit one cycle longer, and a stale
  // held bit lets it pass in the cycle after the entry's message has left.
  always_ff @(posedge clk) begin
    if (rst) begin
      blocking <= '0;
    end else begin
      for (int i = 0; i < FirePoolDepth; i++) begin
        if (hit_push && (free_pick == FirePoolW'(i))) begin
          blocking[i] <= !hit_held;
        end else begin
          blocking[i] <= waiting[i] && !entry_held[i] && !late[i] && !doomed_q[i] &&
              !(pool_pop && pool_pick == FirePoolW'(i)) && !(doom_pop && doom_pick == FirePoolW'(i));
        end
      end
    end
  end

  // Entry readiness and the oldest ready entry. An entry is ready only as the
  // oldest of its session, so that fires of one session leave in arming order,
  // and only once no earlier hit of its tick waits, so that the hits of one tick
  // leave in arming order across sessions. A hit held behind its own message or
  // about to be refused holds back no other session.
  always_comb begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      behind[i] = 1'b0;
      barred[i] = 1'b0;
      for (int j = 0; j < FirePoolDepth; j++) begin
        behind[i] = behind[i] || (waiting[j] && older[j][i] && same_session[j][i]);
        barred[i] = barred[i] || (blocking[j] && mate[j][i]);
      end
    end
    for (int i = 0; i < FirePoolDepth; i++) begin
      doomed[i] = waiting[i] && doomed_q[i];
      ready[i] = waiting[i] && !late[i] && !doomed_q[i] && !behind[i] && !barred[i] &&
          ((built_one[i] && ((entry_session[i] & go_single) != '0)) ||
           (built_pair[i] && ((entry_session[i] & fire_go) != '0)));
    end
    {pool_any, pool_pick} = oldest_pick(ready, older);
    doom_any = 1'b0;
    doom_pick = '0;
    free_any = 1'b0;
    free_pick = '0;
    same_sid = '0;
    for (int i = FirePoolDepth - 1; i >= 0; i--) begin
      if (doomed[i]) begin
        doom_any  = 1'b1;
        doom_pick = FirePoolW'(i);
      end
      if (!valid[i]) begin
        free_any  = 1'b1;
        free_pick = FirePoolW'(i);
      end
    end
    for (int i = 0; i < FirePoolDepth; i++) begin
      same_sid = same_sid + (FirePoolW + 1)'(valid[i] && same_q[i]);
    end
  end

  // Compare the pool's sessions with the hit as it arrives, taking in the entry
  // written in that cycle, so that the count of the hit's session starts from
  // registers
  always_ff @(posedge clk) begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      if (hit_write && (free_pick == FirePoolW'(i))) begin
        same_q[i] <= (hit_entry.sid == in_sid);
      end else begin
        same_q[i] <= (entry[i].sid == in_sid);
      end
    end
  end

  // Take a hit only while the pool is sure to have a place for it when it is
  // classified, counting the registered hit and the hit taken now, neither of
  // which may leave at once. A full pool so holds the hits in the trigger unit.
  always_comb begin
    free_count = '0;
    held_count = '0;
    for (int i = 0; i < FirePoolDepth; i++) begin
      free_count = free_count + (FirePoolW + 1)'(!valid[i]);
      held_count = held_count + (FirePoolW + 1)'(valid[i] && entry_held[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pool_room <= 1'b0;
    end else begin
      pool_room <= (free_count > (FirePoolW + 1)'(hit_valid) + (FirePoolW + 1)'(in_take));
    end
  end

  // Classify the hit in the cycle after it enters
  assign hit_accept = hit_valid;
  // Select the hit's session with its decoded bit, which is quicker than an index
  always_comb begin
    for (int s = 0; s < CfgSessions; s++) begin
      session_live[s] = state[s] == SESS_ACTIVE && gen[s] == hit_entry.gen;
    end
  end

  assign hit_stale = (hit_session & session_live) == '0;
  assign hit_window = (hit_session & msg_started & msg_window) != '0;
  assign hit_go = (hit_one && ((hit_session & go_single) != '0)) ||
      (hit_pair && ((hit_session & fire_go) != '0));
  // A hit goes straight to the scheduler only when no earlier hit of its tick waits
  assign hit_barred = !hit_entry.tick_first && ((tick_open & blocking) != '0);
  // A hit held behind its own message goes through the pool, which counts its place
  assign hit_direct = hit_accept && !hit_refuse && !hit_stale && !hit_window && !hit_held &&
      !pool_any && !hit_barred && hit_go && (same_sid == '0);
  // Only a fire held behind a started message is refused for room, so that at
  // least two places stay open for fires that can go
  assign hit_held = (hit_session & msg_held) != '0;
  assign hit_full = !free_any || hit_held && ((32'(same_sid) >= FirePerSession) ||
                                              (32'(held_count) >= HeldPlaces));

  always_comb begin
    hit_ref_valid = 1'b0;
    hit_ref = '{
        trg: hit_entry.trg,
        tmpl: hit_entry.tmpl,
        sid: hit_entry.sid,
        reason: hit_reason
    };
    hit_push = 1'b0;
    if (hit_accept) begin
      if (hit_refuse) begin
        hit_ref_valid = 1'b1;
      end else if (hit_stale) begin
        hit_ref_valid  = 1'b1;
        hit_ref.reason = RSN_SESSION;
      end else if (hit_direct && fire_take) begin
        hit_push = 1'b0;
      end else if (hit_full) begin
        hit_ref_valid  = 1'b1;
        hit_ref.reason = RSN_QUEUE_FULL;
      end else if (hit_window) begin
        hit_ref_valid  = 1'b1;
        hit_ref.reason = RSN_PEER_WINDOW;
      end else begin
        hit_push = 1'b1;
      end
    end
  end

  // A fire that is its session's next frame on its own is prepared as it is
  // taken. Any other fire needs two IDs for its two variants.
  logic offer_single;
  logic offer_spec;
  logic offer_early;

  // Prepare a speculative hit as it arrives on the issued numbers of its
  // session: its only variant when the session is idle, and the variant for
  // an abort of the frame ahead when it follows one. A hit that waited in the
  // skid register gets its IDs when it is taken instead.
  assign prep_hit = hit.valid && !skid_valid && enter_room && !hit.refuse &&
      (hit.spec == SPEC_HEADER) && fire_go[hit.sid];

  // Give the fields of the last cycle's take from its entry. A hit taken at once
  // was written into the free entry in the same cycle, which stays intact for
  // one more cycle, so no field of the late pick needs a register of its own.
  logic [FirePoolW-1:0] taken_index;

  always_ff @(posedge clk) begin
    taken_index <= pool_any ? pool_pick : free_pick;
  end

  assign prep_taken_sid = entry[taken_index].sid;
  assign prep_taken_tmpl = entry[taken_index].tmpl;
  assign prep_taken_tick = entry[taken_index].tick;

  // A fire can be offered only from the pool or the registered hit, so the
  // preparation of an entering hit reads these registers to leave room for it
  assign prep_fire_may = (waiting != '0) || (hit_valid && !hit_refuse);

  assign offer_single = pool_any ? (built_one[pool_pick] &&
                                    ((entry_session[pool_pick] & go_single) != '0)) :
      (hit_one && ((hit_session & go_single) != '0));
  assign offer_spec = !pool_any && prep_spec_valid;
  assign offer_early = (offer_single && prep_early_ok || offer_spec) &&
      (pool_any ? early_kind[pool_pick] : (hit_entry.spec == SPEC_HEADER));

  // Offer the oldest ready pool entry, else the hit itself
  always_comb begin
    // Whether the fire is on its own is left out of the offer, which is on the
    // scheduler's critical path, so a waiting fire is offered with two free IDs
    fire_valid = (pool_any || hit_direct) && (prep_pair_ok || (offer_spec && prep_early_ok));
    fire_req = '0;
    fire_req.early = offer_early && (offer_single || prep_early_ok);
    fire_req.early_pair = !offer_single;
    fire_req.early_id = offer_spec ? prep_spec_id : prep_early_id;
    fire_req.kind = JOB_FIRE;
    if (pool_any) begin
      fire_req.sid = entry[pool_pick].sid;
      fire_req.trg = entry[pool_pick].trg;
      fire_req.tmpl = entry[pool_pick].tmpl;
      fire_req.spec = entry[pool_pick].spec;
      fire_req.ctr_mask = entry[pool_pick].ctr_mask;
      fire_req.tick = entry[pool_pick].tick;
      fire_req.len = 16'(entry[pool_pick].tmpl_len);
      fire_req.age = age[pool_pick];
    end else begin
      fire_req.sid = hit_entry.sid;
      fire_req.trg = hit_entry.trg;
      fire_req.tmpl = hit_entry.tmpl;
      fire_req.spec = hit_entry.spec;
      fire_req.ctr_mask = hit_entry.ctr_mask;
      fire_req.tick = hit_entry.tick;
      fire_req.len = 16'(hit_entry.tmpl_len);
    end
  end

  // Refuse doomed entries one at a time
  assign pool_ref_valid = doom_any;
  always_comb begin
    pool_ref = '{
        trg: entry[doom_pick].trg,
        tmpl: entry[doom_pick].tmpl,
        sid: entry[doom_pick].sid,
        reason: RSN_SESSION
    };
    if (!doom_gone[doom_pick]) begin
      pool_ref.reason = doom_stale[doom_pick] ? RSN_STALE : RSN_PEER_WINDOW;
    end
  end

  always_comb begin
    fire_sessions = hit_valid ? hit_session : '0;
    if (skid_valid) begin
      fire_sessions = fire_sessions | (CfgSessions'(1) << skid_entry.sid);
    end
    for (int i = 0; i < FirePoolDepth; i++) begin
      if (waiting[i]) begin
        fire_sessions = fire_sessions | entry_session[i];
      end
    end
  end

  always_comb begin
    pool_sessions = fire_sessions;
    for (int i = 0; i < FirePoolDepth; i++) begin
      if (valid[i]) begin
        pool_sessions = pool_sessions | entry_session[i];
      end
    end
  end

  assign hit_write = hit_accept && free_any;
  assign pool_pop  = pool_any && fire_take;
  assign doom_pop  = doom_any && pool_ref_ready;

  // Age the waiting fires. A free entry holds zero, so that a fire starts from
  // zero without the push, which settles late in the cycle.
  always_ff @(posedge clk) begin
    for (int i = 0; i < FirePoolDepth; i++) begin
      if (!valid[i]) begin
        age[i]  <= '0;
        late[i] <= (limit == '0);
      end else begin
        age[i]  <= (age[i] == '1) ? age[i] : age[i] + 1'b1;
        late[i] <= ((age[i] == '1) ? 17'(age[i]) : 17'(age[i]) + 1'b1) >= 17'(limit);
      end
    end
  end

  // Pool bookkeeping. A held fire taken before its message's last segment has left
  // keeps its place until then, so that QUEUE_FULL counts it as held.
  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
      gone  <= '0;
    end else begin
      for (int i = 0; i < FirePoolDepth; i++) begin
        if (gone_free[i]) begin
          valid[i] <= 1'b0;
          gone[i]  <= 1'b0;
        end
      end
      if (pool_pop) begin
        valid[pool_pick] <= entry_held[pool_pick];
        gone[pool_pick]  <= entry_held[pool_pick];
      end
      if (doom_pop) begin
        valid[doom_pick] <= 1'b0;
      end
      if (hit_push) begin
        valid[free_pick] <= 1'b1;
      end
    end
  end

  // Write every registered hit into the free entry, pushed or not, so that the
  // late push only sets the valid bit. The age order of a free entry is never
  // read, and an entry leaving in this cycle may keep its bit.
  always_ff @(posedge clk) begin
    if (hit_write) begin
      entry[free_pick] <= hit_entry;
      entry_session[free_pick] <= hit_session;
      for (int j = 0; j < FirePoolDepth; j++) begin
        older[free_pick][j] <= 1'b0;
        older[j][free_pick] <= valid[j];
        same_session[j][free_pick] <= (entry[j].sid == hit_entry.sid);
        mate[free_pick][j] <= 1'b0;
        mate[j][free_pick] <= valid[j] && tick_open[j] && !hit_entry.tick_first;
      end
    end
  end

  // Mark the entries of the tick whose hits are arriving. The first hit of a tick
  // closes the earlier ticks, pushed or not.
  always_ff @(posedge clk) begin
    if (rst) begin
      tick_open <= '0;
    end else begin
      if (hit_accept && hit_entry.tick_first) begin
        tick_open <= '0;
      end
      if (hit_write) begin
        tick_open[free_pick] <= 1'b1;
      end
    end
  end
endmodule
