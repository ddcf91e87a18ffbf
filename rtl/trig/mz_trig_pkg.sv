// Trigger unit definitions

package mz_trig_pkg;
  import mz_pkg::*;

  localparam int unsigned Banks = 2;
  localparam int unsigned BucketW = (CfgBankBuckets > 1) ? $clog2(CfgBankBuckets) : 1;
  localparam int unsigned WayW = (CfgWays > 1) ? $clog2(CfgWays) : 1;
  localparam int unsigned CamW = (CfgCamEntries > 1) ? $clog2(CfgCamEntries) : 1;
  localparam int unsigned TrgIdxW = (CfgTriggers > 1) ? $clog2(CfgTriggers) : 1;
  localparam int unsigned SessIdxW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;
  localparam int unsigned TmplIdxW = (CfgTemplates > 1) ? $clog2(CfgTemplates) : 1;

  // Candidates of one tick: bank 0 ways, bank 1 ways, then the CAM
  localparam int unsigned BankCands = Banks * CfgWays;
  localparam int unsigned Cands = BankCands + CfgCamEntries;
  localparam int unsigned CandW = $clog2(Cands);

  // Ordering groups for the first stamp stage
  localparam int unsigned GroupSize = 7;
  localparam int unsigned Groups = (Cands + GroupSize - 1) / GroupSize;

  // Ticks whose hits can wait at once, and fires out but not yet reported
  localparam int unsigned HitSlots = 4;
  localparam int unsigned SlotW = $clog2(HitSlots);
  localparam int unsigned OutFires = MaxHitsPerTick;
  // Entries to free hold the hit output only when this queue is nearly full.
  // It takes the last fires of a whole tick, because the update engine frees
  // an entry in several cycles and hits leave one a cycle.
  localparam int unsigned RetireDepth = MaxHitsPerTick + 4;

  // Use counts cover every armed entry and every fire out
  localparam int unsigned UseW = $clog2(
      CfgTriggers + CfgCamEntries + OutFires + HitSlots * Cands + 1
  );

  // Table entry, bank ways and CAM alike
  typedef struct packed {
    logic [InstrW-1:0] instr;
    side_e side;
    cond_e cond;
    logic signed [PriceW-1:0] price;
    tmpl_t tmpl;
    sid_t sid;
    gen_t gen;
    ctr_mask_t ctr_mask;
    logic [TmplLenW-1:0] len;
    logic [FiresW-1:0] fires;
    spec_e spec;
    trg_t trg;
    stamp_t stamp;
  } entry_t;

  // Place of an entry. CAM entries keep their index in way and bucket.
  typedef struct packed {
    logic cam;
    logic bank;
    logic [BucketW-1:0] bucket;
    logic [WayW-1:0] way;
    logic [CamW-1:0] cam_index;
  } loc_t;

  typedef struct packed {
    logic valid;
    loc_t loc;
  } locmap_t;

  // One hit waiting in a slot
  typedef struct packed {
    trg_t trg;
    tmpl_t tmpl;
    sid_t sid;
    gen_t gen;
    spec_e spec;
    ctr_mask_t ctr_mask;
    logic [TmplLenW-1:0] len;
    stamp_t stamp;
    logic last_fire;
  } hit_rec_t;

  // Trigger to retire, with the template and session of its last hit
  typedef struct packed {
    trg_t  trg;
    tmpl_t tmpl;
    sid_t  sid;
    gen_t  gen;
  } retire_t;

  // Reservations of one select stage, as the fires each hit leaves
  typedef struct packed {
    logic valid;
    logic [Cands-1:0] hit;
    logic [Banks-1:0][BucketW-1:0] bucket;
    logic [Cands-1:0][FiresW-1:0] fires;
  } reserve_t;

  // Refusal of a hit decided at the compare, which sends it beside the arming order
  typedef enum logic [1:0] {
    ASIDE_SESSION = 2'd0,
    ASIDE_KILL = 2'd1,
    ASIDE_RATE = 2'd2
  } aside_e;

  function automatic refuse_reason_e aside_reason(input aside_e code);
    unique case (code)
      ASIDE_KILL: return RSN_KILL;
      ASIDE_RATE: return RSN_RATE;
      default: return RSN_SESSION;
    endcase
  endfunction

  // Template binding kept per template
  typedef struct packed {
    sid_t sid;
    ctr_mask_t ctr_mask;
    logic [TmplLenW-1:0] len;
  } tmpl_info_t;

  // Serial-number order of two arming stamps, ties to the lower index. The
  // top bit of a - b is the two top bits and the borrow out of the bits
  // below, and the borrow is found by a compare tree instead of a carry chain.
  localparam int unsigned StampTreeW = 2 ** $clog2(StampW - 1);

  function automatic logic stamp_before(input stamp_t a, input stamp_t b);
    logic [StampTreeW-1:0] less;
    logic [StampTreeW-1:0] equal;
    less  = '0;
    equal = '1;
    for (int i = 0; i < StampW - 1; i++) begin
      less[i]  = !a[i] && b[i];
      equal[i] = a[i] == b[i];
    end
    for (int span = 1; span < StampTreeW; span *= 2) begin
      for (int i = 0; i < StampTreeW; i += 2 * span) begin
        less[i]  = less[i+span] || (equal[i+span] && less[i]);
        equal[i] = equal[i+span] && equal[i];
      end
    end
    return a[StampW-1] ^ b[StampW-1] ^ less[0];
  endfunction

  // Completion detail of ARM and MODIFY: place code in [15:0] (bit 15 for the
  // CAM, else bank in bit 14, bucket from bit 2, way in [1:0]), the CAM again
  // in bit 63, and the stamp from bit 24
  function automatic logic [63:0] place_detail(input loc_t loc, input stamp_t stamp);
    logic [63:0] detail;
    detail = '0;
    detail[63] = loc.cam;
    if (loc.cam) begin
      detail[15]   = 1'b1;
      detail[14:0] = 15'(loc.cam_index);
    end else begin
      detail[14]   = loc.bank;
      detail[13:2] = 12'(loc.bucket);
      detail[1:0]  = 2'(loc.way);
    end
    detail[24+:StampW] = stamp;
    return detail;
  endfunction

  // Candidate index of a place
  function automatic int unsigned cand_of(input logic cam, input logic [CamW-1:0] cam_index,
                                          input logic bank, input logic [WayW-1:0] way);
    if (cam) begin
      return BankCands + int'(cam_index);
    end
    return int'(bank) * CfgWays + int'(way);
  endfunction

  // Apply a reservation to a copy of the entry at one place
  function automatic entry_t reserved(input entry_t entry, input loc_t loc, input reserve_t rsv);
    entry_t result;
    int unsigned index;
    result = entry;
    index  = cand_of(loc.cam, loc.cam_index, loc.bank, loc.way);
    if (rsv.valid && rsv.hit[index] && (loc.cam || rsv.bucket[loc.bank] == loc.bucket)) begin
      result.fires = rsv.fires[index];
    end
    return result;
  endfunction

  // Same place, CAM index or bank, bucket and way
  function automatic logic same_place(input loc_t a, input loc_t b);
    if (a.cam || b.cam) begin
      return a.cam && b.cam && a.cam_index == b.cam_index;
    end
    return a.bank == b.bank && a.bucket == b.bucket && a.way == b.way;
  endfunction

  // Lowest set way of a row
  function automatic logic [WayW-1:0] lowest_way(input logic [CfgWays-1:0] row);
    logic [WayW-1:0] way;
    way = '0;
    for (int w = CfgWays - 1; w >= 0; w--) begin
      if (row[w]) begin
        way = WayW'(w);
      end
    end
    return way;
  endfunction

  function automatic logic [BucketW-1:0] bucket_of(input logic bank,
                                                   input logic [InstrW-1:0] instr);
    if (CfgBankBuckets == 1) begin
      return '0;
    end
    return bank ? bucket_hash1(instr) [BucketW-1:0] : bucket_hash0(instr) [BucketW-1:0];
  endfunction

endpackage
