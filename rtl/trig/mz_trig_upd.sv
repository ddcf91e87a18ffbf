// Table updates: commands, retirement and CAM drain

module mz_trig_upd
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input  logic clk,
    input  logic rst,
    output logic init_done,

    // Commands and completions
    input logic cmd_valid,
    output logic cmd_ready,
    input logic [1:0][AxiDataW-1:0] cmd_words,
    input logic [3:0] cmd_nwords,
    output logic done_valid,
    input logic done_ready,
    output tag_t done_tag,
    output opcode_e done_opcode,
    output status_e done_status,
    output logic [63:0] done_detail,

    // Entries to free after their last or stale hit
    input  logic    retire_valid,
    input  retire_t retire_rec,
    output logic    retire_pop,

    // Cycles free for an update: a read, and an entry into the tick order
    input logic read_slot,
    input logic enter_slot,

    // Reservations of the select stage now, and of the last select whose
    // write-back the row read cannot see yet
    input reserve_t rsv_now,
    input reserve_t rsv_recent,

    // Hits of the select stage that took the last fire of their entry
    input logic [Cands-1:0] gone_now,

    // Table
    input logic [Banks-1:0][CfgBankBuckets-1:0][CfgWays-1:0] free_ways,
    input entry_t [CfgCamEntries-1:0] cam_entry,
    input logic [CfgCamEntries-1:0] cam_valid,
    output logic rd_req,
    output logic [Banks-1:0][BucketW-1:0] rd_bucket,
    input entry_t [BankCands-1:0] rd_entry,
    output logic [1:0] place_en,
    output loc_t [1:0] place_loc,
    output entry_t [1:0] place_entry,
    output logic vacate_en,
    output loc_t vacate_loc,

    // Update in flight, shown to the compare stage
    output logic fwd_bank,
    output logic fwd_cam,
    output logic fwd_after,
    output logic [1:0] fwd_place,
    output logic fwd_vacate,

    // Templates and fires out
    output logic info_rd,
    output logic [TmplIdxW-1:0] info_tmpl,
    input tmpl_info_t info,
    input logic info_bound,
    output logic arm_inc,
    output tmpl_t arm_tmpl,
    output logic free_dec,
    output tmpl_t free_tmpl,
    output trg_t query_trg,
    input logic [7:0] query_count,
    input logic query_pending,

    // Sessions
    input logic [CfgSessions-1:0] active,
    input gen_t [CfgSessions-1:0] cur_gen,
    output logic alloc_en,
    output sid_t alloc_sid,
    output gen_t alloc_gen,
    output logic free_en,
    output sid_t free_sid,
    output gen_t free_gen,

    output stamp_t stamp_next
);
  typedef enum logic [4:0] {
    E_INIT,
    E_IDLE,
    E_LOOKUP,
    E_COUNT,
    E_CHECK,
    E_READ,
    E_RAM,
    E_FETCH,
    E_DECIDE,
    E_SCAN,
    E_ENTER,
    E_SNOOP,
    E_SHOW,
    E_COMMIT,
    E_MAP2,
    E_WAIT,
    E_DONE
  } state_e;

  typedef enum logic [2:0] {
    K_ARM,
    K_MODIFY,
    K_DISARM,
    K_RETIRE,
    K_DRAIN
  } kind_e;

  state_e state;
  kind_e kind;
  logic held;
  cmd_arm_w0_t head;
  logic signed [PriceW-1:0] price;
  trg_t trg;
  logic [TrgIdxW-1:0] sweep;

  loc_t old_loc;
  tmpl_t old_tmpl;
  sid_t old_sid;
  gen_t old_gen;
  entry_t new_entry;
  logic rows_new;
  entry_t current;
  entry_t fetched;
  entry_t [BankCands-1:0] fresh_row;
  logic pick_found;
  loc_t pick_loc;
  logic [CandW-1:0] scan;
  logic scan_valid;
  entry_t [BankCands-1:0] row;
  logic [Banks-1:0][BucketW-1:0] row_bucket;
  entry_t scan_resident;
  loc_t scan_loc;
  logic scan_bank;
  logic [WayW-1:0] scan_way;
  logic [BucketW-1:0] scan_bucket;
  logic scan_last;
  logic fetch_valid;
  entry_t fetch_resident;
  loc_t fetch_loc;
  logic fetch_bank;
  logic [WayW-1:0] fetch_way;
  logic [BucketW-1:0] fetch_bucket;
  logic fetch_last;
  logic moving;

  logic [1:0] commit_place;
  loc_t [1:0] commit_loc;
  entry_t [1:0] commit_entry;
  logic commit_snoop;
  loc_t commit_source;
  logic commit_vacate;
  logic commit_ok;
  logic snoop_on;
  logic committed;
  logic map2_en;
  logic left_now;
  logic trigger_left;
  (* keep *) trg_t check_trg;
  logic trg_match;
  tmpl_t retire_tmpl;
  sid_t retire_sid;
  gen_t retire_gen;
  logic [Banks-1:0][BucketW-1:0] place_bucket;
  logic [Banks-1:0] bank_gone;
  logic bucket_gone;
  logic cam_gone;
  logic late_bucket;
  logic late_cam;
  logic late_place;
  logic [Banks-1:0] freed_en;
  logic [Banks-1:0][BucketW-1:0] freed_bucket;
  logic [TrgIdxW-1:0] map2_trg;
  locmap_t map2_data;
  locmap_t map1_data;
  tmpl_t free_tmpl_q;

  logic map_we;
  logic [TrgIdxW-1:0] map_waddr;
  locmap_t map_wdata;
  logic map_re;
  logic [TrgIdxW-1:0] map_raddr;
  locmap_t map_rd;

  logic [CamW-1:0] drain_ptr;
  logic [CfgCamEntries-1:0] drain_hot;
  logic [Banks-1:0][BucketW-1:0] drain_bucket;
  logic shown_bank;
  logic [Cands-1:0] old_hot;
  logic old_cam;
  logic old_bank;
  logic [BucketW-1:0] old_bucket;
  logic [CfgWays-1:0] scan_free;
  logic shown_cam;
  logic drain_go;

  cmd_arm_w0_t cmd_head;
  cmd_arm_w1_t cmd_price;
  cmd_disarm_t cmd_disarm;
  logic unused_fields;


  assign cmd_head = cmd_arm_w0_t'(cmd_words[0]);
  assign cmd_price = cmd_arm_w1_t'(cmd_words[1]);
  assign cmd_disarm = cmd_disarm_t'(cmd_words[0]);

  // Command fields this unit has no use for
  assign unused_fields = ^{head, cmd_price.reserved, cmd_disarm.reserved, cmd_disarm.tag, cmd_disarm.opcode};
  assign query_trg = trg;
  assign init_done = state != E_INIT;

  // Copies of table entries follow the reservations of ticks ahead of the
  // update until it enters the tick order, then stay as they are. The snoop
  // and the row fetch are flagged a cycle ahead from the fixed order of
  // their states, because their enables reach every bit of the copies.
  logic fetching;

  always_ff @(posedge clk) begin
    snoop_on <= !(state inside {E_SNOOP, E_SHOW, E_COMMIT});
    fetching <= state == E_RAM;
    if (rst) begin
      snoop_on <= 1'b1;
      fetching <= 1'b0;
    end
  end

  // Show the update to the compare stage from the cycle after its entry
  // until its writes can be read back
  // Decode the states that show the update a cycle early, from the fixed
  // order snoop, show, commit, second map write
  always_ff @(posedge clk) begin
    if (rst) begin
      shown_bank <= 1'b0;
      shown_cam  <= 1'b0;
    end else begin
      shown_bank <= state inside {E_SNOOP, E_SHOW, E_COMMIT};
      shown_cam  <= state inside {E_SNOOP, E_SHOW};
    end
  end

  assign fwd_bank = commit_ok && shown_bank;
  assign fwd_cam = commit_ok && shown_cam;
  assign fwd_after = state == E_MAP2;
  assign fwd_place = commit_place;
  assign fwd_vacate = commit_vacate;

  // Entry at the old place as the read returns it
  assign fetched = old_loc.cam ? cam_entry[old_loc.cam_index] :
      rd_entry[CandW'(old_loc.bank)*CandW'(CfgWays)+CandW'(old_loc.way)];

  // Apply a reservation to the entry at the old place, which is also held
  // one-hot to pick the reservation without a decoder
  function automatic entry_t reserved_old(input entry_t entry, input logic [Cands-1:0] hot,
                                          input logic cam, input logic bank,
                                          input logic [BucketW-1:0] bucket, input reserve_t rsv);
    entry_t result;
    logic [FiresW-1:0] fires;
    result = entry;
    fires  = '0;
    for (int i = 0; i < Cands; i++) begin
      fires = fires | (hot[i] ? rsv.fires[i] : '0);
    end
    if (rsv.valid && (rsv.hit & hot) != '0 && (cam || rsv.bucket[bank] == bucket)) begin
      result.fires = fires;
    end
    return result;
  endfunction

  // The trigger has left the table once its last fire is reserved, and its
  // place may hold another trigger since. The ID is compared as the entry is
  // fetched, against a copy of its own, because the ID register also drives
  // the wide fire count compares.
  always_ff @(posedge clk) begin
    check_trg <= trg;
    if (fetching && !rows_new) begin
      trg_match <= fetched.trg == check_trg;
    end
  end

  assign left_now = !trg_match || current.fires == '0;

  assign old_cam = old_loc.cam;
  assign old_bank = old_loc.bank;
  assign old_bucket = old_loc.bucket;

  // Place of one way of the rows read
  function automatic loc_t row_loc(input int unsigned index,
                                   input logic [Banks-1:0][BucketW-1:0] buckets);
    loc_t loc;
    loc = '0;
    loc.bank = 1'(index / CfgWays);
    loc.bucket = buckets[loc.bank];
    loc.way = WayW'(index % CfgWays);
    return loc;
  endfunction

  // Rows as the read returns them, with the reservations it missed
  always_comb begin
    for (int i = 0; i < BankCands; i++) begin
      loc_t here;
      here = row_loc(i, row_bucket);
      fresh_row[i] = reserved(reserved(rd_entry[i], here, rsv_recent), here, rsv_now);
    end
  end

  // Place for an ARM, a MODIFY that moves or a drain move
  mz_trig_target u_target (
      .clk(clk),
      .idle(state == E_IDLE),
      .check(state == E_CHECK),
      .instr(head.instr),
      .drain_bucket(drain_bucket),
      .free_ways(free_ways),
      .exclude(kind == K_MODIFY && !old_loc.cam),
      .own_bank(old_loc.bank),
      .own_bucket(old_loc.bucket),
      .own_way(old_loc.way),
      .bucket(place_bucket),
      .pick_found(pick_found),
      .pick_loc(pick_loc)
  );

  // Find the places that a tick ahead frees with their last fire after the
  // pick above has read the free ways
  always_comb begin
    bucket_gone = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      bank_gone[b] = rsv_now.valid && (gone_now[b*CfgWays+:CfgWays] != '0);
      bucket_gone  = bucket_gone || (bank_gone[b] && rsv_now.bucket[b] == place_bucket[b]);
    end
    cam_gone = rsv_now.valid && (gone_now[Cands-1:BankCands] != '0);
  end

  always_ff @(posedge clk) begin
    if (state == E_IDLE || (state == E_SNOOP && late_place)) begin
      late_bucket <= 1'b0;
      late_cam <= 1'b0;
    end else begin
      late_bucket <= late_bucket || bucket_gone;
      late_cam <= late_cam || cam_gone;
    end
  end

  assign late_place = late_bucket || bucket_gone || ((late_cam || cam_gone) && commit_loc[0].cam);

  // Tell the drain which bank rows the write-back frees
  always_ff @(posedge clk) begin
    if (rst) begin
      freed_en <= '0;
    end else begin
      freed_en <= bank_gone;
    end
    freed_bucket <= rsv_now.bucket;
  end

  // Location map
  mz_trig_map u_map (
      .clk(clk),
      .rst(rst),
      .we(map_we),
      .waddr(map_waddr),
      .wdata(map_wdata),
      .re(map_re),
      .raddr(map_raddr),
      .rdata(map_rd)
  );

  // CAM drain
  mz_trig_drain u_drain (
      .clk(clk),
      .rst(rst),
      .place_en(place_en),
      .place_loc(place_loc),
      .place_entry(place_entry),
      .vacate_en(vacate_en && !vacate_loc.cam),
      .vacate_bank(vacate_loc.bank),
      .vacate_bucket(vacate_loc.bucket),
      .freed_en(freed_en),
      .freed_bucket(freed_bucket),
      .cam_valid(cam_valid),
      .free_ways(free_ways),
      .drain_ptr(drain_ptr),
      .drain_hot(drain_hot),
      .drain_bucket(drain_bucket),
      .drain_go(drain_go)
  );

  // Control outputs of the current state
  always_comb begin
    cmd_ready = 1'b0;
    retire_pop = 1'b0;
    rd_req = 1'b0;
    rd_bucket[0] = old_loc.bucket;
    rd_bucket[1] = old_loc.bucket;
    if (rows_new) begin
      rd_bucket[0] = bucket_of(1'b0, new_entry.instr);
      rd_bucket[1] = bucket_of(1'b1, new_entry.instr);
    end
    map_re = 1'b0;
    map_raddr = TrgIdxW'(trg);
    info_rd = 1'b0;
    info_tmpl = TmplIdxW'(head.tmpl);
    place_en = '0;
    place_loc = commit_loc;
    place_entry = commit_entry;
    vacate_en = 1'b0;
    vacate_loc = old_loc;
    map_we = 1'b0;
    map_waddr = TrgIdxW'(trg);
    map_wdata = map1_data;
    arm_inc = 1'b0;
    arm_tmpl = new_entry.tmpl;
    free_dec = 1'b0;
    free_tmpl = free_tmpl_q;
    alloc_en = 1'b0;
    alloc_sid = new_entry.sid;
    alloc_gen = new_entry.gen;
    free_en = 1'b0;
    free_sid = old_sid;
    free_gen = old_gen;

    unique case (state)
      E_INIT: begin
        map_we = 1'b1;
        map_waddr = sweep;
        map_wdata = '0;
      end
      E_IDLE: begin
        if (retire_valid) begin
          retire_pop = 1'b1;
        end else if (!held) begin
          cmd_ready = cmd_valid;
        end
      end
      E_LOOKUP: begin
        map_re  = 1'b1;
        info_rd = 1'b1;
      end
      E_READ: begin
        rd_req = 1'b1;
      end
      E_COMMIT: begin
        if (commit_ok) begin
          place_en = commit_place;
          vacate_en = commit_vacate;
          map_we = (kind != K_DRAIN || commit_place[0]) && !trigger_left;
          if (kind == K_DRAIN) begin
            map_waddr = TrgIdxW'(commit_entry[0].trg);
          end
          arm_inc  = kind inside {K_ARM, K_MODIFY};
          alloc_en = kind inside {K_ARM, K_MODIFY};
          free_en  = kind inside {K_MODIFY, K_DISARM, K_RETIRE} && !trigger_left;
        end
      end
      E_MAP2: begin
        map_we = map2_en && commit_ok;
        map_waddr = map2_trg;
        map_wdata = map2_data;
      end
      E_WAIT: begin
        free_dec = !query_pending;
      end
      default: begin
      end
    endcase
  end

  // Read the free ways of the fetched resident's other bucket in every
  // cycle, so that the state decode does not gate the read
  always_ff @(posedge clk) begin
    scan_free <= free_ways[!fetch_bank][fetch_bucket];
  end

  // Sequence one update. The reset comes last and takes the control state
  // alone, so that it gates no data register.
  // Keep copies of the rows and of the entry at the old place as the read
  // returns them, with the reservations it missed
  always_ff @(posedge clk) begin
    if (snoop_on) begin
      current <= reserved_old(current, old_hot, old_cam, old_bank, old_bucket, rsv_now);
      for (int i = 0; i < BankCands; i++) begin
        row[i] <= reserved(row[i], row_loc(i, row_bucket), rsv_now);
      end
    end
    if (fetching) begin
      row <= fresh_row;
      if (!rows_new) begin
        current <= reserved_old(
            reserved_old(
                fetched, old_hot, old_cam, old_bank, old_bucket, rsv_recent
            ),
            old_hot,
            old_cam,
            old_bank,
            old_bucket,
            rsv_now
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_on) begin
      scan_resident  <= reserved(scan_resident, scan_loc, rsv_now);
      fetch_resident <= reserved(fetch_resident, fetch_loc, rsv_now);
      if (commit_snoop) begin
        commit_entry[0] <= reserved(commit_entry[0], commit_source, rsv_now);
      end
    end

    unique case (state)
      E_INIT: begin
        sweep <= sweep + 1'b1;
        if (sweep == TrgIdxW'(CfgTriggers - 1)) begin
          state <= E_IDLE;
        end
      end

      E_IDLE: begin
        rows_new <= 1'b0;
        moving <= 1'b0;
        commit_place <= '0;
        commit_vacate <= 1'b0;
        commit_snoop <= 1'b0;
        committed <= 1'b0;
        map2_en <= 1'b0;
        trigger_left <= 1'b0;
        if (retire_valid) begin
          kind <= K_RETIRE;
          trg <= retire_rec.trg;
          retire_tmpl <= retire_rec.tmpl;
          retire_sid <= retire_rec.sid;
          retire_gen <= retire_rec.gen;
          state <= E_LOOKUP;
        end else if (held) begin
          held  <= 1'b0;
          trg   <= head.trg;
          kind  <= (head.opcode == OP_ARM) ? K_ARM : K_MODIFY;
          state <= E_LOOKUP;
        end else if (cmd_valid) begin
          head <= cmd_head;
          price <= cmd_price.price;
          trg <= cmd_head.trg;
          done_tag <= cmd_head.tag;
          done_opcode <= cmd_head.opcode;
          done_status <= ST_OK;
          done_detail <= '0;
          state <= E_LOOKUP;
          unique case (cmd_head.opcode)
            OP_ARM, OP_MODIFY: begin
              kind <= (cmd_head.opcode == OP_ARM) ? K_ARM : K_MODIFY;
              if (cmd_nwords != 4'd2 || cmd_head.words != 8'd2) begin
                done_status <= ST_BAD_LENGTH;
                state <= E_DONE;
              end else if (32'(cmd_head.trg) >= CfgTriggers || 32'(cmd_head.tmpl) >= CfgTemplates ||
                             cmd_head.fires == '0 || cmd_head.cond > COND_EQ) begin
                done_status <= ST_BAD_FIELD;
                state <= E_DONE;
              end
            end
            OP_DISARM: begin
              kind <= K_DISARM;
              if (cmd_nwords != 4'd1 || cmd_disarm.words != 8'd1) begin
                done_status <= ST_BAD_LENGTH;
                state <= E_DONE;
              end else if (32'(cmd_disarm.trg) >= CfgTriggers) begin
                done_status <= ST_BAD_FIELD;
                state <= E_DONE;
              end
            end
            default: begin
              done_status <= ST_BAD_OPCODE;
              state <= E_DONE;
            end
          endcase
        end else if (drain_go) begin
          kind <= K_DRAIN;
          old_loc <= '0;
          old_loc.cam <= 1'b1;
          old_loc.cam_index <= drain_ptr;
          old_hot <= {drain_hot, {BankCands{1'b0}}};
          state <= E_READ;
        end
      end

      // Wait for the registered fire counts of this trigger
      E_LOOKUP: begin
        state <= E_COUNT;
      end

      E_COUNT: begin
        state <= E_CHECK;
      end

      E_CHECK: begin
        old_loc <= map_rd.loc;
        old_hot <= Cands'(1) << cand_of(
            map_rd.loc.cam, map_rd.loc.cam_index, map_rd.loc.bank, map_rd.loc.way
        );
        new_entry.instr <= head.instr;
        new_entry.side <= head.side;
        new_entry.cond <= head.cond;
        new_entry.price <= price;
        new_entry.tmpl <= head.tmpl;
        new_entry.sid <= info.sid;
        new_entry.gen <= cur_gen[SessIdxW'(info.sid)];
        new_entry.ctr_mask <= info.ctr_mask;
        new_entry.len <= info.len;
        new_entry.fires <= head.fires;
        new_entry.spec <= head.spec;
        new_entry.trg <= head.trg;
        new_entry.stamp <= stamp_next;
        state <= E_READ;
        unique case (kind)
          K_RETIRE: begin
            if (!map_rd.valid) begin
              state <= E_IDLE;
            end
          end
          K_DISARM: begin
            if (!map_rd.valid) begin
              // Gone from the table with its last fire still out
              if (query_count != '0) begin
                done_detail[1:0]  <= DISARM_EXHAUSTED;
                done_detail[15:8] <= query_count;
              end else begin
                done_status <= ST_NO_TRIGGER;
              end
              state <= E_DONE;
            end
          end
          default: begin
            if ((map_rd.valid || kind == K_ARM) && (query_pending || retire_valid)) begin
              // Let a pending retirement of this ID go first, also one of an
              // earlier trigger of the ID that a DISARM has taken out
              held  <= 1'b1;
              state <= E_IDLE;
            end else if (kind == K_MODIFY && !map_rd.valid) begin
              done_status <= ST_NO_TRIGGER;
              state <= E_DONE;
            end else if (!info_bound) begin
              done_status <= ST_NO_TEMPLATE;
              state <= E_DONE;
            end else if (!active[SessIdxW'(info.sid)]) begin
              done_status <= ST_NO_SESSION;
              state <= E_DONE;
            end else if (kind == K_ARM && map_rd.valid) begin
              done_status <= ST_TRG_EXISTS;
              state <= E_DONE;
            end else begin
              rows_new <= kind == K_ARM;
            end
          end
        endcase
      end

      // Read the rows in a cycle that no tick reads
      E_READ: begin
        if (read_slot) begin
          row_bucket <= rd_bucket;
          state <= E_RAM;
        end
      end

      E_RAM: begin
        state <= E_FETCH;
      end

      E_FETCH: begin
        state <= E_DECIDE;
      end

      E_DECIDE: begin
        state <= E_ENTER;
        unique case (kind)
          K_RETIRE: begin
            // Take the template and session from the record where the place
            // holds another trigger already
            old_tmpl  <= trg_match ? current.tmpl : retire_tmpl;
            old_sid   <= trg_match ? current.sid : retire_sid;
            old_gen   <= trg_match ? current.gen : retire_gen;
            map1_data <= '0;
            if (!left_now && active[SessIdxW'(current.sid)] &&
                current.gen == cur_gen[SessIdxW'(current.sid)]) begin
              state <= E_IDLE;
            end
            commit_vacate <= !left_now;
          end
          K_DISARM: begin
            // A trigger that has left with its last fire keeps its map entry
            // and counts, which the retirement of that fire frees
            old_tmpl <= current.tmpl;
            old_sid <= current.sid;
            old_gen <= current.gen;
            commit_vacate <= !left_now;
            trigger_left <= left_now;
            map1_data <= '0;
          end
          K_DRAIN: begin
            commit_place[0] <= pick_found;
            commit_vacate <= pick_found;
            commit_loc[0] <= pick_loc;
            commit_entry[0] <= reserved_old(
                current, old_hot, old_cam, old_bank, old_bucket, rsv_now
            );
            commit_snoop <= 1'b1;
            commit_source <= old_loc;
            map1_data <= {1'b1, pick_loc};
            if (!pick_found) begin
              state <= E_IDLE;
            end
          end
          K_MODIFY: begin
            if (!rows_new && left_now) begin
              // A tick ahead reserved the last fire, so the trigger has left
              done_status <= ST_NO_TRIGGER;
              state <= E_DONE;
            end else if (!rows_new) begin
              old_tmpl <= current.tmpl;
              old_sid <= current.sid;
              old_gen <= current.gen;
              new_entry.stamp <= current.stamp;
              if (current.instr == new_entry.instr) begin
                commit_place[0] <= 1'b1;
                commit_loc[0] <= old_loc;
                commit_entry[0] <= new_entry;
                commit_entry[0].stamp <= current.stamp;
                map1_data <= {1'b1, old_loc};
              end else if (pick_found) begin
                moving <= 1'b1;
                commit_place[0] <= 1'b1;
                commit_loc[0] <= pick_loc;
                commit_entry[0] <= new_entry;
                commit_entry[0].stamp <= current.stamp;
                commit_vacate <= 1'b1;
                map1_data <= {1'b1, pick_loc};
              end else begin
                moving <= 1'b1;
                rows_new <= 1'b1;
                state <= E_READ;
              end
            end else begin
              scan <= '0;
              fetch_valid <= 1'b0;
              scan_valid <= 1'b0;
              state <= E_SCAN;
            end
          end
          default: begin
            if (pick_found) begin
              commit_place[0] <= 1'b1;
              commit_loc[0] <= pick_loc;
              commit_entry[0] <= new_entry;
              map1_data <= {1'b1, pick_loc};
            end else begin
              scan <= '0;
              fetch_valid <= 1'b0;
              scan_valid <= 1'b0;
              state <= E_SCAN;
            end
          end
        endcase
      end

      // Three-stage scan: fetch a resident and hash it, read the free ways of
      // its other bucket, then decide. No update commits during the scan.
      E_SCAN: begin
        logic [CfgWays-1:0] other_free;
        loc_t own;
        loc_t dest;
        logic [CfgCamEntries-1:0] cam_free;
        entry_t resident;
        resident = row[$clog2(BankCands)'(scan)];
        fetch_valid <= 1'b0;
        if (scan < CandW'(BankCands)) begin
          fetch_resident <= reserved(resident, row_loc(int'(scan), row_bucket), rsv_now);
          fetch_loc <= row_loc(int'(scan), row_bucket);
          fetch_bank <= scan >= CandW'(CfgWays);
          fetch_way <= WayW'((scan >= CandW'(CfgWays)) ? scan - CandW'(CfgWays) : scan);
          fetch_bucket <= bucket_of(scan < CandW'(CfgWays), resident.instr);
          fetch_last <= scan == CandW'(BankCands - 1);
          fetch_valid <= 1'b1;
          scan <= scan + 1'b1;
        end

        scan_valid <= fetch_valid;
        scan_resident <= reserved(fetch_resident, fetch_loc, rsv_now);
        scan_loc <= fetch_loc;
        scan_bank <= fetch_bank;
        scan_way <= fetch_way;
        scan_bucket <= fetch_bucket;
        scan_last <= fetch_last;

        other_free = scan_free;
        if (moving && !old_loc.cam && old_loc.bank == !scan_bank && old_loc.bucket == scan_bucket) begin
          other_free[old_loc.way] = 1'b1;
        end
        own = '0;
        own.bank = scan_bank;
        own.bucket = bucket_of(scan_bank, new_entry.instr);
        own.way = scan_way;
        dest = '0;
        dest.bank = !scan_bank;
        dest.bucket = scan_bucket;
        dest.way = lowest_way(other_free);
        cam_free = ~cam_valid;
        if (moving && old_loc.cam) begin
          cam_free[old_loc.cam_index] = 1'b1;
        end
        if (scan_valid && other_free != '0) begin
          commit_place <= 2'b11;
          commit_loc[0] <= dest;
          commit_entry[0] <= reserved(scan_resident, scan_loc, rsv_now);
          commit_snoop <= 1'b1;
          commit_source <= scan_loc;
          commit_loc[1] <= own;
          commit_entry[1] <= new_entry;
          commit_vacate <= moving;
          map1_data <= {1'b1, own};
          map2_en <= 1'b1;
          map2_trg <= TrgIdxW'(scan_resident.trg);
          map2_data <= {1'b1, dest};
          state <= E_ENTER;
        end else if (scan_valid && scan_last) begin
          if (cam_free != '0) begin
            loc_t cam_loc;
            cam_loc = '0;
            cam_loc.cam = 1'b1;
            for (int c = CfgCamEntries - 1; c >= 0; c--) begin
              if (cam_free[c]) begin
                cam_loc.cam_index = CamW'(c);
              end
            end
            commit_place[0] <= 1'b1;
            commit_loc[0] <= cam_loc;
            commit_entry[0] <= new_entry;
            commit_vacate <= moving;
            map1_data <= {1'b1, cam_loc};
            state <= E_ENTER;
          end else begin
            done_status <= ST_TABLE_FULL;
            state <= E_DONE;
          end
        end
      end

      // Enter the tick order in a cycle in which no tick reads and no beat 1
      // is missing, so every tick ahead reserves by the next cycle
      E_ENTER: begin
        if (enter_slot) begin
          state <= E_SNOOP;
        end
      end

      // Take the reservations of the last tick ahead. A MODIFY whose
      // trigger has lost its last fire to them changes nothing.
      // A place whose way a tick ahead freed after the pick is made again,
      // and a drain move is dropped and picked again later.
      E_SNOOP: begin
        if ((kind == K_ARM || moving) && late_place) begin
          commit_ok <= 1'b0;
          commit_place <= '0;
          commit_vacate <= 1'b0;
          commit_snoop <= 1'b0;
          map2_en <= 1'b0;
          moving <= 1'b0;
          rows_new <= kind == K_ARM;
          state <= E_READ;
        end else begin
          commit_ok <= !(kind inside {K_MODIFY, K_DRAIN} && reserved_old(
              current, old_hot, old_cam, old_bank, old_bucket, rsv_now
          ).fires == '0) && !(kind == K_DRAIN && late_place);
          state <= E_SHOW;
        end
      end

      E_SHOW: begin
        state <= E_COMMIT;
      end

      E_COMMIT: begin
        if (commit_ok) begin
          if (kind == K_ARM) begin
            stamp_next <= stamp_next + 1'b1;
          end
          if (kind inside {K_ARM, K_MODIFY}) begin
            done_detail <= place_detail(map1_data.loc, commit_entry[commit_place[1]?1 : 0].stamp);
          end
        end else begin
          done_status <= ST_NO_TRIGGER;
        end
        free_tmpl_q <= old_tmpl;
        committed <= commit_ok;
        state <= E_MAP2;
      end

      // The fires still out count every tick ahead of the update
      E_MAP2: begin
        if (kind == K_DISARM) begin
          done_detail[15:8] <= query_count;
          if (trigger_left || current.fires == '0) begin
            if (query_count != '0) begin
              done_detail[1:0] <= DISARM_EXHAUSTED;
            end else begin
              done_status <= ST_NO_TRIGGER;
            end
          end else if (query_count != '0) begin
            done_detail[1:0] <= DISARM_LOST;
          end else begin
            done_detail[1:0] <= DISARM_WON;
          end
        end
        unique case (kind)
          K_DRAIN:  state <= E_IDLE;
          K_RETIRE: state <= E_WAIT;
          default:  state <= E_DONE;
        endcase
      end

      // Hold the old template until the last hit taken before the update leaves
      E_WAIT: begin
        if (!query_pending) begin
          state <= E_IDLE;
        end
      end

      E_DONE: begin
        if (!done_valid) begin
          done_valid <= 1'b1;
        end else if (done_ready) begin
          done_valid <= 1'b0;
          state <= (kind inside {K_MODIFY, K_DISARM} && committed && !trigger_left) ? E_WAIT : E_IDLE;
        end
      end

      default: state <= E_IDLE;
    endcase

    if (rst) begin
      state <= E_INIT;
      sweep <= '0;
      held <= 1'b0;
      done_valid <= 1'b0;
      stamp_next <= '0;
      rows_new <= 1'b0;
      commit_snoop <= 1'b0;
      commit_ok <= 1'b0;
      fetch_valid <= 1'b0;
      scan_valid <= 1'b0;
    end
  end

endmodule
