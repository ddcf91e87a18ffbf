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

    // Hit arriving for a session that is idle, prepared before it is taken
    input logic hit_arrive,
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

    // Counter commits, as the scheduler settles its jobs
    input logic ctr_commit_valid,
    input sid_t ctr_commit_sid,
    input ctr_mask_t ctr_commit_mask,

    // Counter commits on their way to the template unit
    input logic ctr_valid,
    input sid_t ctr_sid,
    input ctr_mask_t ctr_inc_mask,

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

  logic [PrepIds-1:0] free;
  logic [CountW-1:0] free_count;
  logic out_valid;
  prep_id_t out_id;
  logic out_take;
  logic [PrepIds-1:0] wait_now;

  // IDs that a new request may take: not owned, no request waiting and the
  // results of the last one drained
  always_comb begin
    free_count = '0;
    for (int i = 0; i < PrepIds; i++) begin
      free[i] = !owned[i] && !want[i] && !(out_valid && (out_id == prep_id_t'(i))) &&
          (life[i] == '0);
      free_count = free_count + CountW'(free[i]);
    end
  end

  // A fire on its own takes the highest free ID at once. Any other fire
  // reserves two, and takes the lowest ones at its allocation. The reserve
  // keeps the two picks apart.
  assign early_ok = (free_count > reserved);
  assign pair_ok  = (free_count >= reserved + CountW'(2));

  always_comb begin
    early_id = '0;
    for (int i = 0; i < PrepIds; i++) begin
      if (free[i]) begin
        early_id = prep_id_t'(i);
      end
    end
  end

  logic [1:0] low_valid;
  prep_id_t [1:0] low_id;

  always_comb begin
    low_valid = '0;
    low_id = '0;
    for (int i = PrepIds - 1; i >= 0; i--) begin
      if (free[i]) begin
        low_valid = {low_valid[0], 1'b1};
        low_id = {low_id[0], prep_id_t'(i)};
      end
    end
  end

  // Settle the counters of a request as the scheduler settles its job
  function automatic ctr_ahead_t settle(input ctr_ahead_t ahead, input sid_t sid);
    ctr_ahead_t result;
    result = ahead;
    if (ctr_commit_valid && (sid == ctr_commit_sid)) begin
      for (int c = 0; c < AppCtrs; c++) begin
        result[c] = ahead[c] - 2'(ctr_commit_mask[c]);
      end
    end
    return result;
  endfunction

  // Requests of this cycle
  logic take_early;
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

  assign take_early = take && take_req.early && !(spec_valid && (take_req.early_id == spec_id));

  assign alloc_fire = alloc_valid && (alloc_job.kind == JOB_FIRE);
  assign alloc_early = alloc_fire && alloc_job.early;
  assign alloc_early_id = alloc_job.early_id;

  // A follower prepared at its hit holds the variant for an abort of the
  // frame ahead, and takes one more ID for the other variant
  assign alloc_split = alloc_early && alloc_job.early_pair && alloc_job.has_lead;
  assign alloc_two = alloc_fire && !alloc_early && alloc_job.has_lead;

  always_comb begin
    early_req = '{
        sid: take_req.sid,
        tmpl: take_req.tmpl,
        tick: take_req.tick,
        ctr_ahead: iss_ahead[take_req.sid],
        tls: sess_tls[take_req.sid],
        rec: iss_rec[take_req.sid],
        alt: 1'b0
    };
    commit_req = '{
        sid: alloc_job.sid,
        tmpl: alloc_job.tmpl,
        tick: alloc_job.tick,
        ctr_ahead: alloc_job.ctr_ahead,
        tls: (alloc_job.hdr.mode != MODE_TCP),
        rec: alloc_job.rec_seq,
        alt: 1'b0
    };
    alt_req = commit_req;
    alt_req.ctr_ahead = alloc_job.alt_ctr_ahead;
    alt_req.rec = alloc_job.alt_rec_seq;
    alt_req.alt = 1'b1;
  end

  // An early request is checked against its variant of the job. A mismatch
  // replaces the request, and sends it again if it was already taken.
  assign check_req = alloc_split ? alt_req : commit_req;
  assign restart = alloc_early && ((req[alloc_early_id].rec != check_req.rec) ||
                                   (req[alloc_early_id].ctr_ahead != check_req.ctr_ahead));
  assign restart_taken = taken[alloc_early_id] || (out_take && (out_id == alloc_early_id));

  // A hit that arrives while nothing waits is prepared in the cycle it enters
  // the fire pool, on the highest free ID. The pool takes that ID if the hit
  // goes on at once as its session's only frame, and otherwise it is dropped.
  logic spec_go;
  logic spec_used;
  prep_req_t spec_req;

  assign spec_go = hit_arrive && early_ok && !take && (wait_now == '0) && (!out_valid || out_take);
  assign spec_used = spec_valid && take && take_req.early && (take_req.early_id == spec_id);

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

  always_ff @(posedge clk) begin
    if (rst) begin
      spec_valid <= 1'b0;
    end else begin
      spec_valid <= spec_go;
    end
    spec_id <= early_id;
  end

  // Request contents, settled every cycle
  always_ff @(posedge clk) begin
    for (int i = 0; i < PrepIds; i++) begin
      if (spec_go && (early_id == prep_id_t'(i))) begin
        req[i] <= spec_req;
        req[i].ctr_ahead <= settle(spec_req.ctr_ahead, spec_req.sid);
      end else if (take_early && (take_req.early_id == prep_id_t'(i))) begin
        req[i] <= early_req;
        req[i].ctr_ahead <= settle(early_req.ctr_ahead, early_req.sid);
      end else if (restart && (alloc_early_id == prep_id_t'(i))) begin
        req[i] <= check_req;
        req[i].ctr_ahead <= settle(check_req.ctr_ahead, check_req.sid);
      end else if ((alloc_fire && !alloc_early || alloc_split) && low_valid[0] &&
                   (low_id[0] == prep_id_t'(i))) begin
        req[i] <= alloc_two ? alt_req : commit_req;
        req[i].ctr_ahead <= settle(
            alloc_two ? alt_req.ctr_ahead : commit_req.ctr_ahead, commit_req.sid
        );
      end else if (alloc_two && low_valid[1] && (low_id[1] == prep_id_t'(i))) begin
        req[i] <= commit_req;
        req[i].ctr_ahead <= settle(commit_req.ctr_ahead, commit_req.sid);
      end else begin
        req[i].ctr_ahead <= settle(req[i].ctr_ahead, req[i].sid);
      end
    end
  end

  // New requests of this cycle, one bit per ID
  logic [PrepIds-1:0] push;
  logic [PrepIds-1:0] grab;
  logic [PrepIds-1:0] drop;

  always_comb begin
    push = '0;
    grab = '0;
    drop = '0;
    if (spec_go) begin
      push[early_id] = 1'b1;
      grab[early_id] = 1'b1;
    end
    if (spec_valid && !spec_used) begin
      drop[spec_id] = 1'b1;
    end
    if (take_early) begin
      push[take_req.early_id] = 1'b1;
      grab[take_req.early_id] = 1'b1;
    end
    if (restart && restart_taken) begin
      push[alloc_early_id] = 1'b1;
    end
    if (alloc_fire && !alloc_early || alloc_split) begin
      push[low_id[0]] = 1'b1;
      grab[low_id[0]] = 1'b1;
      if (alloc_two) begin
        push[low_id[1]] = 1'b1;
        grab[low_id[1]] = 1'b1;
      end
    end
    if (job_take) begin
      drop[flight_prep[job_idx].id] = 1'b1;
      if (flight_prep[job_idx].two) begin
        drop[flight_prep[job_idx].alt_id] = 1'b1;
      end
    end
  end

  // Reserve for fires taken without an ID
  always_ff @(posedge clk) begin
    if (rst) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + ((take && !take_req.early) ? CountW'(2) : '0) +
          CountW'(take && take_req.early && take_req.early_pair) -
          ((alloc_fire && !alloc_early) ? CountW'(2) : '0) -
          CountW'(alloc_early && alloc_job.early_pair) - (refuse ? CountW'(2) : '0);
    end
  end

  // Present the oldest waiting request, else a new one at once
  logic pick_any;
  prep_id_t pick_id;

  assign out_take = out_valid && prep.ready;
  assign wait_now = want & ~(out_valid ? (PrepIds'(1) << out_id) : '0);

  always_comb begin
    pick_any = 1'b0;
    pick_id  = '0;
    for (int i = 0; i < PrepIds; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < PrepIds; j++) begin
        if (wait_now[j] && older[j][i]) begin
          beaten = 1'b1;
        end
      end
      if (wait_now[i] && !beaten) begin
        pick_any = 1'b1;
        pick_id  = prep_id_t'(i);
      end
    end
    if (!pick_any) begin
      if (spec_go) begin
        pick_any = 1'b1;
        pick_id  = early_id;
      end else if (take_early) begin
        pick_any = 1'b1;
        pick_id  = take_req.early_id;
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
        if (grab[i]) begin
          owned[i] <= 1'b1;
        end else if (drop[i]) begin
          owned[i] <= 1'b0;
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

  // IDs and counts of each frame's variants
  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      if (alloc_split) begin
        flight_prep[alloc_idx] <= '{
            two: 1'b1,
            id: low_id[0],
            round: round[low_id[0]] + 1'b1,
            alt_id: alloc_early_id,
            alt_round: round[alloc_early_id] + prep_round_t'(push[alloc_early_id])
        };
      end else if (alloc_early) begin
        flight_prep[alloc_idx] <= '{
            two: 1'b0,
            id: alloc_early_id,
            round: round[alloc_early_id] + prep_round_t'(push[alloc_early_id]),
            alt_id: alloc_early_id,
            alt_round: round[alloc_early_id] + prep_round_t'(push[alloc_early_id])
        };
      end else if (alloc_job.has_lead) begin
        flight_prep[alloc_idx] <= '{
            two: 1'b1,
            id: low_id[1],
            round: round[low_id[1]] + 1'b1,
            alt_id: low_id[0],
            alt_round: round[low_id[0]] + 1'b1
        };
      end else begin
        flight_prep[alloc_idx] <= '{
            two: 1'b0,
            id: low_id[0],
            round: round[low_id[0]] + 1'b1,
            alt_id: low_id[0],
            alt_round: round[low_id[0]] + 1'b1
        };
      end
    end
  end

  assign job_prep_id = flight_prep[job_idx].id;
  assign job_prep_round = flight_prep[job_idx].round;
  assign job_prep_alt_id = flight_prep[job_idx].alt_id;
  assign job_prep_alt_round = flight_prep[job_idx].alt_round;

  // Present the request, with the counter commits that the template unit has
  // not yet seen
  always_comb begin
    prep.valid = out_valid;
    prep.id = out_id;
    prep.sid = req[out_id].sid;
    prep.tmpl = req[out_id].tmpl;
    prep.tick = req[out_id].tick;
    prep.tls = req[out_id].tls;
    prep.rec = req[out_id].rec;
    prep.alt = req[out_id].alt;
    for (int c = 0; c < AppCtrs; c++) begin
      prep.ctr_ahead[c] = req[out_id].ctr_ahead[c] +
          2'(ctr_valid && (ctr_sid == req[out_id].sid) && ctr_inc_mask[c]);
    end
  end
endmodule
