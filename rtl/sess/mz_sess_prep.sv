// Fire prepare IDs

module mz_sess_prep
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    // IDs left for the next fire taken by the scheduler
    output logic early_ok,
    output prep_id_t early_id,
    output logic pair_ok,

    // Hit arriving for a session that is idle, prepared before it is taken, and
    // whether the pool or the registered hit can offer a fire in the same cycle
    input logic hit_arrive,
    input logic fire_may,
    input sid_t hit_sid,
    input tmpl_t hit_tmpl,
    input tick_t hit_tick,
    output logic spec_valid,
    output prep_id_t spec_id,

    // Fire taken by the scheduler
    input logic take,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that a preparation needs are read
    input job_req_t take_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // Fields of the fire taken in the cycle before, read from the pool
    input sid_t taken_sid,
    input tmpl_t taken_tmpl,
    input tick_t taken_tick,
    input rec_t iss_rec[CfgSessions],
    input ctr_ahead_t iss_ahead[CfgSessions],
    input logic [CfgSessions-1:0] sess_tls,

    // Fire allocated a frame, or refused before it
    input logic alloc_valid,
    input flight_idx_t alloc_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t alloc_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic refuse,
    // The refused fire's own ID, if it was prepared as it was taken
    input logic refuse_early,
    input logic refuse_early_pair,
    input prep_id_t refuse_early_id,

    // Counter commits, as the scheduler settles its jobs
    input logic ctr_commit_valid,
    input sid_t ctr_commit_sid,
    input ctr_mask_t ctr_commit_mask,

    // Counter commits on their way to the template unit, one cycle behind the
    // commits above, which the bound checker compares
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ctr_valid,
    input sid_t ctr_sid,
    input ctr_mask_t ctr_inc_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // Job taken by the frame builder
    input logic job_take,
    input flight_idx_t job_idx,
    output prep_id_t job_prep_id,
    output prep_round_t job_prep_round,
    output prep_id_t job_prep_alt_id,
    output prep_round_t job_prep_alt_round,

    mz_prep_if.src prep
);
  localparam int unsigned CountW = $clog2(PrepIds + 1);
  localparam int unsigned BudgetW = CountW + 1;
  localparam int unsigned LifeW = $clog2(PrepLife + 1);
  // Cycles from the frame builder's take to the last payload fact of the job
  localparam int unsigned ReleaseGuard = 6;

  typedef struct packed {
    sid_t sid;
    tmpl_t tmpl;
    tick_t tick;
    ctr_ahead_t ctr_ahead;
    logic tls;
    rec_t rec;
    logic alt;
  } prep_req_t;

  typedef struct packed {
    logic two;
    prep_id_t id;
    prep_round_t round;
    prep_id_t alt_id;
    prep_round_t alt_round;
  } flight_prep_t;

  // Allocated fire, as far as its preparation needs it
  typedef struct packed {
    logic early;
    logic early_pair;
    prep_id_t early_id;
    logic has_lead;
    sid_t sid;
    tmpl_t tmpl;
    tick_t tick;
    logic tls;
    rec_t rec;
    rec_t alt_rec;
    ctr_ahead_t ctr_ahead;
    ctr_ahead_t alt_ctr_ahead;
  } alloc_fire_t;

  // State of each ID
  prep_req_t req[PrepIds];
  prep_round_t round[PrepIds];
  logic [PrepIds-1:0] owned;
  logic [PrepIds-1:0] want;
  logic [PrepIds-1:0] taken;
  logic [PrepIds-1:0][LifeW-1:0] life;
  logic [PrepIds-1:0][PrepIds-1:0] older;
  logic [CountW-1:0] reserved;
  flight_prep_t flight_prep[FlightDepth];

  logic [PrepIds-1:0] free_raw;
  logic [PrepIds-1:0] free;
  logic [CountW-1:0] free_count;
  logic [BudgetW-1:0] reserve_now;
  logic out_valid;
  prep_id_t out_id;
  logic out_take;
  logic [PrepIds-1:0] wait_now;

  // Highest and lowest free IDs, and the IDs given by an allocation
  logic [1:0] high_valid;
  prep_id_t [1:0] high_id;
  prep_id_t [1:0] low_id;
  logic give_one;
  logic give_two;

  // Settle the counters of a request with the commit of the cycle before. The
  // template unit takes in that commit on the counter port in the same cycle, so
  // a request presented unsettled already counts as the unit will see it.
  logic commit_q;
  sid_t commit_sid_q;
  ctr_mask_t commit_mask_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= ctr_commit_valid;
    end
    commit_sid_q  <= ctr_commit_sid;
    commit_mask_q <= ctr_commit_mask;
  end

  function automatic ctr_ahead_t settle(input ctr_ahead_t ahead, input sid_t sid);
    ctr_ahead_t result;
    result = ahead;
    if (commit_q && (sid == commit_sid_q)) begin
      for (int c = 0; c < AppCtrs; c++) begin
        result[c] = ahead[c] - 2'(commit_mask_q[c]);
      end
    end
    return result;
  endfunction

  // Register the scheduler's take and allocation on entry. Both come late in
  // their cycle. The IDs of an allocation are chosen in its cycle, and every
  // request is written a cycle after its event.
  logic take_q;
  logic take_early_q;
  logic take_pair_q;
  prep_id_t take_id_q;
  logic alloc_q;
  logic [1:0] give_q;
  prep_id_t [1:0] give_id_q;
  flight_idx_t alloc_idx_q;
  alloc_fire_t alloc_fire_q;
  logic refuse_q;
  logic refuse_early_q;
  logic refuse_pair_q;
  prep_id_t refuse_id_q;
  logic cancel;

  always_ff @(posedge clk) begin
    if (rst) begin
      take_q   <= 1'b0;
      alloc_q  <= 1'b0;
      give_q   <= '0;
      refuse_q <= 1'b0;
    end else begin
      take_q   <= take;
      alloc_q  <= alloc_valid && (alloc_job.kind == JOB_FIRE);
      give_q   <= {give_two, give_one};
      refuse_q <= refuse;
    end
    refuse_early_q <= refuse_early;
    refuse_pair_q <= refuse_early_pair;
    refuse_id_q <= refuse_early_id;
    take_early_q <= take_req.early;
    take_pair_q <= take_req.early_pair;
    take_id_q <= take_req.early_id;
    alloc_idx_q <= alloc_idx;
    give_id_q <= low_id;
    alloc_fire_q <= '{
        early: alloc_job.early,
        early_pair: alloc_job.early_pair,
        early_id: alloc_job.early_id,
        has_lead: alloc_job.has_lead,
        sid: alloc_job.sid,
        tmpl: alloc_job.tmpl,
        tick: alloc_job.tick,
        tls: (alloc_job.hdr.mode != MODE_TCP),
        rec: alloc_job.rec_seq,
        alt_rec: alloc_job.alt_rec_seq,
        ctr_ahead: alloc_job.ctr_ahead,
        alt_ctr_ahead: alloc_job.alt_ctr_ahead
    };
  end

  // Check a hit's early ID against the take of the cycle after its arrival
  logic spec_chk;
  prep_id_t spec_chk_id;
  logic spec_used;
  logic take_give;

  always_ff @(posedge clk) begin
    if (rst) begin
      spec_chk <= 1'b0;
    end else begin
      spec_chk <= spec_valid;
    end
    spec_chk_id <= spec_id;
  end

  assign spec_used = spec_chk && take_q && take_early_q && (take_id_q == spec_chk_id);
  assign take_give = take_q && take_early_q && !(spec_chk && (take_id_q == spec_chk_id));

  // IDs that a new request may take: not owned, no request waiting, the results
  // of the last one drained, and not given by the registered take
  always_comb begin
    free_count = '0;
    for (int i = 0; i < PrepIds; i++) begin
      free_raw[i] = !owned[i] && !want[i] && !(out_valid && (out_id == prep_id_t'(i))) &&
          (life[i] == '0);
      free[i] = free_raw[i] && !(take_give && (take_id_q == prep_id_t'(i)));
      free_count = free_count + CountW'(free[i]);
    end
  end

  // Count the reserve of the registered take as if it were already booked
  assign reserve_now = BudgetW'(reserved) + ((take_q && !take_early_q) ? BudgetW'(2) : '0) +
      BudgetW'(take_q && take_early_q && take_pair_q);

  // Find the two highest and the two lowest free IDs

  always_comb begin
    high_valid = '0;
    high_id = '0;
    for (int i = 0; i < PrepIds; i++) begin
      if (free[i]) begin
        high_valid = {high_valid[0], 1'b1};
        high_id = {high_id[0], prep_id_t'(i)};
      end
    end
    low_id = '0;
    for (int i = PrepIds - 1; i >= 0; i--) begin
      if (free[i]) begin
        low_id = {low_id[0], prep_id_t'(i)};
      end
    end
  end

  // A fire on its own takes a high free ID at once. Any other fire reserves two,
  // and takes the lowest ones at its allocation. The reserve keeps the picks apart.
  // An entering hit takes the highest free ID, so a take in the same cycle is
  // given the next one.
  assign early_ok = (BudgetW'(free_count) > reserve_now);
  assign pair_ok  = (BudgetW'(free_count) >= reserve_now + BudgetW'(2));
  assign early_id = high_valid[1] ? high_id[1] : high_id[0];

  // IDs given by the allocation of this cycle: the lowest free one for a fire
  // without an early ID and for the second variant of an early follower, and
  // the next one for the first variant of a follower without an early ID
  logic alloc_now;
  logic alloc_now_early;

  assign alloc_now = alloc_valid && (alloc_job.kind == JOB_FIRE);
  assign alloc_now_early = alloc_now && alloc_job.early;
  assign give_one = alloc_now && !alloc_job.early ||
      alloc_now_early && alloc_job.early_pair && alloc_job.has_lead;
  assign give_two = alloc_now && !alloc_job.early && alloc_job.has_lead;

  // Requests of this cycle
  logic alloc_fire;
  logic alloc_early;
  logic alloc_split;
  logic alloc_two;
  prep_id_t alloc_early_id;
  logic restart;
  logic restart_taken;
  prep_req_t early_req;
  prep_req_t commit_req;
  prep_req_t alt_req;
  prep_req_t check_req;

  assign alloc_fire = alloc_q;
  assign alloc_early = alloc_fire && alloc_fire_q.early;
  assign alloc_early_id = alloc_fire_q.early_id;

  // A follower prepared at its hit holds the variant for an abort of the
  // frame ahead, and takes one more ID for the other variant
  assign alloc_split = alloc_early && alloc_fire_q.early_pair && alloc_fire_q.has_lead;
  assign alloc_two = alloc_fire && !alloc_early && alloc_fire_q.has_lead;

  always_comb begin
    early_req = '{
        sid: taken_sid,
        tmpl: taken_tmpl,
        tick: taken_tick,
        ctr_ahead: iss_ahead[taken_sid],
        tls: sess_tls[taken_sid],
        rec: iss_rec[taken_sid],
        alt: 1'b0
    };
    commit_req = '{
        sid: alloc_fire_q.sid,
        tmpl: alloc_fire_q.tmpl,
        tick: alloc_fire_q.tick,
        ctr_ahead: alloc_fire_q.ctr_ahead,
        tls: alloc_fire_q.tls,
        rec: alloc_fire_q.rec,
        alt: 1'b0
    };
    alt_req = commit_req;
    alt_req.ctr_ahead = alloc_fire_q.alt_ctr_ahead;
    alt_req.rec = alloc_fire_q.alt_rec;
    alt_req.alt = 1'b1;
  end

  // An early request is checked against its variant of the job. A mismatch
  // replaces the request, and sends it again if it was already taken.
  assign check_req = alloc_split ? alt_req : commit_req;
  assign restart = alloc_early && ((req[alloc_early_id].rec != check_req.rec) || (settle(
      req[alloc_early_id].ctr_ahead, req[alloc_early_id].sid
  ) != settle(
      check_req.ctr_ahead, check_req.sid
  )));
  assign restart_taken = taken[alloc_early_id] || (out_take && (out_id == alloc_early_id));

  // A hit that arrives while nothing waits is prepared in the cycle it enters,
  // on the highest free ID. The pool takes that ID if the hit goes on at once as
  // its session's only frame, and otherwise it is dropped. While a fire can be
  // offered in the same cycle, the hit leaves room for that fire's IDs.
  logic spec_room;
  logic spec_go;
  prep_id_t spec_pick;
  prep_req_t spec_req;

  assign spec_room = fire_may ? (BudgetW'(free_count) >= reserve_now + BudgetW'(3)) :
      (BudgetW'(free_count) > reserve_now);
  assign spec_go = hit_arrive && spec_room && (wait_now == '0) && (!out_valid || out_take);
  assign spec_pick = high_id[0];

  always_comb begin
    spec_req = '{
        sid: hit_sid,
        tmpl: hit_tmpl,
        tick: hit_tick,
        ctr_ahead: iss_ahead[hit_sid],
        tls: sess_tls[hit_sid],
        rec: iss_rec[hit_sid],
        alt: 1'b0
    };
  end

  // Register the hit's request with its ID. It is written into the request
  // registers in the next cycle, while the output reads it from here.
  prep_req_t spec_req_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      spec_valid <= 1'b0;
    end else begin
      spec_valid <= spec_go;
    end
    spec_id <= spec_pick;
    spec_req_q <= spec_req;
  end

  // Request contents. A take's request holds the commits up to the cycle
  // before. One of a hit or an allocation is written a cycle after its event and
  // settled as it is written, and a waiting one is settled every cycle.
  always_ff @(posedge clk) begin
    for (int i = 0; i < PrepIds; i++) begin
      if (spec_valid && (spec_id == prep_id_t'(i))) begin
        req[i] <= spec_req_q;
        req[i].ctr_ahead <= settle(spec_req_q.ctr_ahead, spec_req_q.sid);
      end else if (take_give && (take_id_q == prep_id_t'(i))) begin
        req[i] <= early_req;
      end else if (restart && (alloc_early_id == prep_id_t'(i))) begin
        req[i] <= check_req;
        req[i].ctr_ahead <= settle(check_req.ctr_ahead, check_req.sid);
      end else if (give_q[0] && (give_id_q[0] == prep_id_t'(i))) begin
        req[i] <= alloc_two ? alt_req : commit_req;
        req[i].ctr_ahead <= settle(
            alloc_two ? alt_req.ctr_ahead : commit_req.ctr_ahead, commit_req.sid
        );
      end else if (give_q[1] && (give_id_q[1] == prep_id_t'(i))) begin
        req[i] <= commit_req;
        req[i].ctr_ahead <= settle(commit_req.ctr_ahead, commit_req.sid);
      end else begin
        req[i].ctr_ahead <= settle(req[i].ctr_ahead, req[i].sid);
      end
    end
  end

  // IDs and rounds of the allocated frame's variants
  flight_prep_t alloc_prep;
  flight_prep_t job_prep;

  always_comb begin
    if (alloc_split) begin
      alloc_prep = '{
          two: 1'b1,
          id: give_id_q[0],
          round: round[give_id_q[0]],
          alt_id: alloc_early_id,
          alt_round: round[alloc_early_id] + prep_round_t'(restart && restart_taken)
      };
    end else if (alloc_early) begin
      alloc_prep = '{
          two: 1'b0,
          id: alloc_early_id,
          round: round[alloc_early_id] + prep_round_t'(restart && restart_taken),
          alt_id: alloc_early_id,
          alt_round: round[alloc_early_id] + prep_round_t'(restart && restart_taken)
      };
    end else if (alloc_fire_q.has_lead) begin
      alloc_prep = '{
          two: 1'b1,
          id: give_id_q[1],
          round: round[give_id_q[1]],
          alt_id: give_id_q[0],
          alt_round: round[give_id_q[0]]
      };
    end else begin
      alloc_prep = '{
          two: 1'b0,
          id: give_id_q[0],
          round: round[give_id_q[0]],
          alt_id: give_id_q[0],
          alt_round: round[give_id_q[0]]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      flight_prep[alloc_idx_q] <= alloc_prep;
    end
  end

  // The frame builder can take a job in the cycle after its allocation, while
  // its IDs are given here, so that job reads them on the way into the table
  assign job_prep = (alloc_fire && (alloc_idx_q == job_idx)) ? alloc_prep : flight_prep[job_idx];

  assign job_prep_id = job_prep.id;
  assign job_prep_round = job_prep.round;
  assign job_prep_alt_id = job_prep.alt_id;
  assign job_prep_alt_round = job_prep.alt_round;

  // New requests of this cycle, one bit per ID
  logic [PrepIds-1:0] push;
  logic [PrepIds-1:0] grab;
  logic [PrepIds-1:0] drop;

  always_comb begin
    push = '0;
    grab = '0;
    drop = '0;
    if (spec_go) begin
      push[spec_pick] = 1'b1;
      grab[spec_pick] = 1'b1;
    end
    if (spec_chk && !spec_used) begin
      drop[spec_chk_id] = 1'b1;
    end
    if (take_give) begin
      push[take_id_q] = 1'b1;
      grab[take_id_q] = 1'b1;
    end
    if (restart && restart_taken) begin
      push[alloc_early_id] = 1'b1;
    end
    if (give_one) begin
      push[low_id[0]] = 1'b1;
      grab[low_id[0]] = 1'b1;
    end
    if (give_two) begin
      push[low_id[1]] = 1'b1;
      grab[low_id[1]] = 1'b1;
    end
    if (cancel) begin
      drop[refuse_id_q] = 1'b1;
    end
    if (job_take) begin
      drop[job_prep.id] = 1'b1;
      if (job_prep.two) begin
        drop[job_prep.alt_id] = 1'b1;
      end
    end
  end

  // Reserve for fires taken without an ID
  always_ff @(posedge clk) begin
    if (rst) begin
      reserved <= '0;
    end else begin
      reserved <= CountW'(reserve_now) - ((alloc_now && !alloc_job.early) ? CountW'(2) : '0) -
          CountW'(alloc_now_early && alloc_job.early_pair) -
          (refuse_q ? (refuse_early_q ? CountW'(refuse_pair_q) : CountW'(2)) : '0);
    end
  end

  // Present the oldest waiting request, else a new one at once
  logic pick_any;
  prep_id_t pick_id;
  oldest_t waiting;
  logic [OldestWidth-1:0][OldestWidth-1:0] older_wide;

  always_comb begin
    older_wide = '0;
    for (int i = 0; i < PrepIds; i++) begin
      for (int j = 0; j < PrepIds; j++) begin
        older_wide[j][i] = older[j][i];
      end
    end
  end

  assign out_take = out_valid && prep.ready;
  assign wait_now = want & ~(out_valid ? (PrepIds'(1) << out_id) : '0);
  assign waiting  = oldest_pick(OldestWidth'(wait_now), older_wide);

  always_comb begin
    pick_any = waiting.valid;
    pick_id  = prep_id_t'(waiting.index);
    if (!pick_any) begin
      if (spec_go) begin
        pick_any = 1'b1;
        pick_id  = spec_pick;
      end else if (take_give) begin
        pick_any = 1'b1;
        pick_id  = take_id_q;
      end else if (push != '0) begin
        pick_any = 1'b1;
        for (int i = PrepIds - 1; i >= 0; i--) begin
          if (push[i]) begin
            pick_id = prep_id_t'(i);
          end
        end
      end
    end
  end

  logic load_out;
  assign load_out = !out_valid || out_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (load_out) begin
      out_valid <= pick_any;
    end
    if (load_out) begin
      out_id <= pick_id;
    end
  end

  // Waiting requests and their age order. A request picked straight into the
  // output never waits.
  always_ff @(posedge clk) begin
    if (rst) begin
      want <= '0;
    end else begin
      for (int i = 0; i < PrepIds; i++) begin
        if (push[i] && !(load_out && pick_any && (pick_id == prep_id_t'(i)) && !wait_now[i])) begin
          want[i] <= 1'b1;
        end else if (load_out && pick_any && (pick_id == prep_id_t'(i))) begin
          want[i] <= 1'b0;
        end else if (cancel && (refuse_id_q == prep_id_t'(i))) begin
          want[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PrepIds; i++) begin
      for (int j = 0; j < PrepIds; j++) begin
        if (push[i] && push[j]) begin
          older[j][i] <= (j < i);
        end else if (push[i]) begin
          older[j][i] <= want[j];
        end else if (push[j]) begin
          older[j][i] <= 1'b0;
        end
      end
    end
  end

  // Withdraw the request of a fire refused after it was prepared as it was taken
  assign cancel = refuse_q && refuse_early_q;

  // Ownership, request counts, and the time left until the results drain
  always_ff @(posedge clk) begin
    if (rst) begin
      owned <= '0;
      taken <= '0;
      life  <= '0;
      for (int i = 0; i < PrepIds; i++) begin
        round[i] <= '0;
      end
    end else begin
      for (int i = 0; i < PrepIds; i++) begin
        // A job taken in the cycle its IDs are given releases them at once
        if (drop[i]) begin
          owned[i] <= 1'b0;
        end else if (grab[i]) begin
          owned[i] <= 1'b1;
        end
        if (push[i]) begin
          round[i] <= round[i] + 1'b1;
        end
        if (out_take && (out_id == prep_id_t'(i))) begin
          taken[i] <= 1'b1;
          life[i]  <= LifeW'(PrepLife);
        end else begin
          if (push[i]) begin
            taken[i] <= 1'b0;
          end
          // A released ID also waits until the template unit has handed its
          // payload facts to the frame, which can queue behind the frame ahead
          if (drop[i] && (life[i] < LifeW'(ReleaseGuard))) begin
            life[i] <= LifeW'(ReleaseGuard);
          end else if (life[i] != '0) begin
            life[i] <= life[i] - 1'b1;
          end
        end
      end
    end
  end

  // Present the request. One given to a hit or by the allocation of the cycle
  // before is written only now, so it is read from its register.
  prep_req_t out_req;

  always_comb begin
    if (spec_valid && (out_id == spec_id)) begin
      out_req = spec_req_q;
    end else if (give_q[0] && (out_id == give_id_q[0])) begin
      out_req = alloc_two ? alt_req : commit_req;
    end else if (give_q[1] && (out_id == give_id_q[1])) begin
      out_req = commit_req;
    end else begin
      out_req = req[out_id];
    end
    prep.valid = out_valid;
    prep.id = out_id;
    prep.sid = out_req.sid;
    prep.tmpl = out_req.tmpl;
    prep.tick = out_req.tick;
    prep.tls = out_req.tls;
    prep.rec = out_req.rec;
    prep.alt = out_req.alt;
    prep.ctr_ahead = out_req.ctr_ahead;
  end
endmodule
