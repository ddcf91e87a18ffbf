// Keystream record proof harness

module mz_aes_ksbuf_fv
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    localparam int unsigned SessW = $clog2(CfgSessions),
    localparam int unsigned LastBlock = KsBlocksPerRecord - 1,
    localparam int unsigned Flight = 2
) (
    input logic clk,
    input logic rst,

    // Keystream block under watch, fixed for the whole run
    input logic [SessW-1:0] watch_sid,
    input logic watch_slot,
    input ks_block_t watch_block,

    // Session table: install, handback and host messages
    input logic inst_valid,
    input logic [SessW-1:0] inst_sid,
    input rec_t inst_rec,
    input logic drop_valid,
    input logic [SessW-1:0] drop_sid,
    input logic msg_give,
    input logic [SessW-1:0] msg_sid,

    // Template store: successful TMPL_LOAD pulses
    input logic load_valid,
    input logic [SessW-1:0] load_sid,
    input logic [TmplLenW-1:0] load_len,

    // Frame builder: one TLS fire read at a time
    input logic fire_start,
    input logic [SessW-1:0] fire_sid,
    input logic fire_read,
    input ks_block_t fire_block,
    input logic fire_pass,
    input logic fire_abort,
    input logic fire_end,

    // Precompute reader
    input logic pre_req,
    input logic [SessW-1:0] pre_sid,
    input logic pre_slot,
    input ks_block_t pre_block,

    // Cipher pipeline
    input logic rb_ready,
    input logic wr_go,
    input ks_block_t wr_block
);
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

  // Watched block stays the same
  logic [SessW-1:0] watch_sid_q;
  logic watch_slot_q;
  ks_block_t watch_block_q;

  always_ff @(posedge clk) begin
    watch_sid_q   <= watch_sid;
    watch_slot_q  <= watch_slot;
    watch_block_q <= watch_block;
  end

  always_comb begin
    assume (32'(watch_block) <= LastBlock);
    if (!first_cycle) begin
      assume (watch_sid == watch_sid_q && watch_slot == watch_slot_q &&
              watch_block == watch_block_q);
    end
  end

  mz_rec_if rec ();
  mz_ks_rd_if ks_fire ();
  mz_ks_rd_if ks_pre ();

  logic [CfgSessions-1:0] active;
  gen_t [CfgSessions-1:0] gen;
  rec_t next_rec[CfgSessions];
  logic start_ready;
  logic rb_valid;
  sid_t rb_sid;
  logic rb_slot;
  rec_t rb_rec;
  ks_block_t rb_first;
  ks_block_t rb_last;
  logic wr_valid;
  blk_tag_t wr_tag;
  rec_t wr_rec;

  mz_aes_ksbuf u_ksbuf (
      .clk(clk),
      .rst(rst),
      .sess_active(active),
      .sess_gen(gen),
      .start_valid(inst_valid),
      .start_ready(start_ready),
      .start_sid(inst_sid),
      .start_rec(inst_rec),
      .drop(drop_valid),
      .drop_sid(drop_sid),
      .load(load_valid),
      .load_sid(load_sid),
      .load_len(load_len),
      .rec(rec),
      .rb_valid(rb_valid),
      .rb_ready(rb_ready),
      .rb_sid(rb_sid),
      .rb_slot(rb_slot),
      .rb_rec(rb_rec),
      .rb_first(rb_first),
      .rb_last(rb_last),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_data('0),
      .wr_rec(wr_rec),
      .ks_fire(ks_fire),
      .ks_pre(ks_pre)
  );

  // Frame builder reader state
  logic reading;
  logic [SessW-1:0] read_sid;
  rec_t read_rec;
  ks_block_t read_last;
  logic read_given;
  logic [KsReadLatency-1:0] read_pipe;

  // Installs: a session is installed only while handed back, and never
  // while the frame builder still reads its last frame
  logic inst_take;

  assign inst_take = inst_valid && start_ready;

  always_comb begin
    if (inst_valid) begin
      assume (start_ready && !active[inst_sid]);
      // Record numbers start near zero or near the wrap
      assume (inst_rec < rec_t'(4) || inst_rec > ~rec_t'(4));
      assume (!(reading && read_sid == inst_sid));
      assume (!(drop_valid && drop_sid == inst_sid));
    end
    if (drop_valid) begin
      assume (active[drop_sid]);
    end
  end

  // Loads: a successful TMPL_LOAD names an installed session and a body of
  // 1 to 256 bytes. Commands run one at a time, so a load never meets an
  // install or handback of its session.
  always_comb begin
    if (load_valid) begin
      assume (active[load_sid]);
      assume (load_len != '0 && 32'(load_len) <= MaxTmplBytes);
      assume (!(inst_valid && inst_sid == load_sid));
      assume (!(drop_valid && drop_sid == load_sid));
    end
  end

  // Nothing moves during reset
  always_comb begin
    if (rst) begin
      assume (!inst_valid && !drop_valid && !load_valid && !msg_give && !fire_start);
      assume (!fire_read);
      assume (!fire_pass && !fire_abort && !fire_end && !pre_req && !rb_ready && !wr_go);
    end
  end

  // Record consumption: one give a cycle, fire or host message
  logic fire_give;

  assign fire_give = reading && fire_pass && !read_given;

  always_comb begin
    rec.give = fire_give || msg_give;
    rec.give_sid = fire_give ? sid_t'(read_sid) : sid_t'(msg_sid);
    rec.give_rec = next_rec[fire_give?read_sid : msg_sid];
    rec.give_hold = fire_give;
    rec.read_done = reading && read_given && fire_end;
    rec.read_done_sid = sid_t'(read_sid);
  end

  always_comb begin
    if (msg_give) begin
      assume (!fire_give && active[msg_sid]);
      // A message waits for a fire of its session before its checksum beat
      assume (!(reading && !read_given && read_sid == msg_sid));
      assume (!(inst_valid && inst_sid == msg_sid));
      assume (!(fire_start && fire_sid == msg_sid));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      if (rst) begin
        active[s] <= 1'b0;
        gen[s] <= '0;
      end else if (inst_take && inst_sid == SessW'(s)) begin
        active[s] <= 1'b1;
        gen[s] <= gen[s] + 1'b1;
      end else if (drop_valid && drop_sid == SessW'(s)) begin
        active[s] <= 1'b0;
      end
      if (inst_take && inst_sid == SessW'(s)) begin
        next_rec[s] <= inst_rec;
      end else if (rec.give && rec.give_sid == sid_t'(s)) begin
        next_rec[s] <= next_rec[s] + 1'b1;
      end
    end
  end

  // Slot status as the session table sees it: built with a record and not
  // cleared since
  logic [CfgSessions-1:0][KsSlots-1:0] seen_built;
  rec_t seen_rec[CfgSessions][KsSlots];
  ks_block_t seen_last[CfgSessions][KsSlots];
  ks_block_t built_last;

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      for (int k = 0; k < KsSlots; k++) begin
        if (rst || (inst_take && inst_sid == SessW'(s)) ||
            (ks_fire.clear && ks_fire.clear_sid == sid_t'(s) && ks_fire.clear_slot == 1'(k))) begin
          seen_built[s][k] <= 1'b0;
        end else if (ks_fire.built && ks_fire.built_sid == sid_t'(s) &&
                     ks_fire.built_slot == 1'(k)) begin
          seen_built[s][k] <= 1'b1;
        end
        if (ks_fire.built && ks_fire.built_sid == sid_t'(s) && ks_fire.built_slot == 1'(k)) begin
          seen_rec[s][k]  <= ks_fire.built_rec;
          seen_last[s][k] <= built_last;
        end
      end
    end
  end

  // A fire starts on its session's next record once that slot is current,
  // passes its checksum beat or aborts, and ends after its last read returned
  logic start_ok;

  assign start_ok = active[fire_sid] && seen_built[fire_sid][next_rec[fire_sid][0]] &&
      seen_rec[fire_sid][next_rec[fire_sid][0]] == next_rec[fire_sid];

  always_comb begin
    if (fire_start) begin
      assume (!reading && start_ok);
    end
    // Reads stay within the blocks that the slot was built with, which cover
    // every template armed on the session
    if (fire_read) begin
      assume (reading && fire_block <= read_last);
    end
    if (fire_pass) begin
      assume (reading && !read_given && !fire_abort);
    end
    if (fire_abort) begin
      assume (reading && !read_given);
    end
    if (fire_end) begin
      assume (reading && read_given && read_pipe == '0 && !fire_read);
    end
    if (pre_req) begin
      assume (32'(pre_block) <= LastBlock);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reading <= 1'b0;
      read_given <= 1'b0;
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[KsReadLatency-2:0], fire_read};
      if (fire_start) begin
        reading <= 1'b1;
        read_given <= 1'b0;
        read_sid <= fire_sid;
        read_rec <= next_rec[fire_sid];
        read_last <= seen_last[fire_sid][next_rec[fire_sid][0]];
      end else if (fire_abort || rec.read_done) begin
        reading <= 1'b0;
      end else if (fire_give) begin
        read_given <= 1'b1;
      end
    end
  end

  always_comb begin
    ks_fire.req = fire_read;
    ks_fire.sid = sid_t'(read_sid);
    ks_fire.slot = read_rec[0];
    ks_fire.block = fire_block;
    ks_pre.req = pre_req;
    ks_pre.sid = sid_t'(pre_sid);
    ks_pre.slot = pre_slot;
    ks_pre.block = pre_block;
  end

  // Cipher pipeline: up to two rebuilds in flight, written in order with
  // rising block numbers from the first to the last block of the take.
  // Blocks may be left out, which only makes a rebuild faster than the real
  // pipeline can.
  logic [1:0] flight_count;
  logic [SessW-1:0] flight_sid[Flight];
  logic flight_slot[Flight];
  gen_t flight_gen[Flight];
  rec_t flight_rec[Flight];
  logic [Flight-1:0] flight_has_rec;
  logic [Flight-1:0] flight_started;
  ks_block_t flight_block[Flight];
  ks_block_t flight_first[Flight];
  ks_block_t flight_last[Flight];
  logic rb_take;
  logic rb_take_q;
  logic [0:0] rb_take_index_q;
  logic write_last;

  assign rb_take = rb_valid && rb_ready;
  assign wr_valid = wr_go;
  assign write_last = wr_block == flight_last[0];

  always_comb begin
    wr_tag = '0;
    wr_tag.kind = BLK_REBUILD;
    wr_tag.sid = sid_t'(flight_sid[0]);
    wr_tag.gen = flight_gen[0];
    wr_tag.slot = flight_slot[0];
    wr_tag.block = wr_block;
    wr_tag.last = write_last;
    wr_rec = flight_rec[0];
  end

  always_comb begin
    if (rb_ready) begin
      assume (flight_count < 2'(Flight));
    end
    if (wr_go) begin
      assume (flight_count != '0 && flight_has_rec[0] && !rb_take_q);
      assume (wr_block >= flight_first[0] && wr_block <= flight_last[0]);
      assume (!flight_started[0] || wr_block > flight_block[0]);
      // Only blocks other than the watched one may be left out
      if (flight_sid[0] == watch_sid && flight_slot[0] == watch_slot &&
          watch_block >= flight_first[0] && watch_block <= flight_last[0] &&
          (!flight_started[0] || flight_block[0] < watch_block)) begin
        assume (wr_block <= watch_block);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      flight_count <= '0;
      flight_has_rec <= '0;
      flight_started <= '0;
      rb_take_q <= 1'b0;
    end else begin
      rb_take_q <= rb_take;
      rb_take_index_q <= 1'(flight_count - 2'(wr_go && write_last));
      if (wr_go && write_last) begin
        flight_sid[0]   <= flight_sid[1];
        flight_slot[0]  <= flight_slot[1];
        flight_gen[0]   <= flight_gen[1];
        flight_rec[0]   <= flight_rec[1];
        flight_first[0] <= flight_first[1];
        flight_last[0]  <= flight_last[1];
        flight_has_rec  <= {1'b0, flight_has_rec[1]};
        flight_started  <= {1'b0, flight_started[1]};
        flight_block[0] <= flight_block[1];
      end else if (wr_go) begin
        flight_started[0] <= 1'b1;
        flight_block[0]   <= wr_block;
      end
      if (rb_take) begin
        flight_sid[1'(flight_count-2'(wr_go&&write_last))]   <= SessW'(rb_sid);
        flight_slot[1'(flight_count-2'(wr_go&&write_last))]  <= rb_slot;
        flight_gen[1'(flight_count-2'(wr_go&&write_last))]   <= gen[SessW'(rb_sid)];
        flight_first[1'(flight_count-2'(wr_go&&write_last))] <= rb_first;
        flight_last[1'(flight_count-2'(wr_go&&write_last))]  <= rb_last;
      end
      if (rb_take_q) begin
        flight_rec[rb_take_index_q] <= rb_rec;
        flight_has_rec[rb_take_index_q] <= 1'b1;
      end
      flight_count <= flight_count + 2'(rb_take) - 2'(wr_go && write_last);
    end
  end

  // Last block of the rebuild that the next built report closes
  always_ff @(posedge clk) begin
    if (wr_go && write_last) begin
      built_last <= flight_last[0];
    end
  end

  // Record and generation last written into the watched block
  logic shadow_valid;
  rec_t shadow_rec;
  gen_t shadow_gen;
  logic watch_fill;
  logic watch_read;

  assign watch_fill = ks_fire.fill && SessW'(ks_fire.fill_sid) == watch_sid &&
      ks_fire.fill_slot == watch_slot && ks_fire.fill_block == watch_block;
  assign watch_read = fire_read && read_sid == watch_sid && read_rec[0] == watch_slot &&
      fire_block == watch_block;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_valid <= 1'b0;
    end else if (watch_fill) begin
      shadow_valid <= 1'b1;
      shadow_rec   <= ks_fire.fill_rec;
      shadow_gen   <= gen[watch_sid];
    end
  end

  // The block a fire reads was written for its session, generation and record
  a_ks_record :
  assert property (@(posedge clk) rst || !watch_read ||
                   (shadow_valid && shadow_rec == read_rec && shadow_gen == gen[watch_sid]));

  // and no block that the fire can read is written again until its last read
  // has returned. Blocks past the last block of the build that the fire
  // started on may be written by an extension of the slot.
  a_ks_held :
  assert property (@(posedge clk) rst || !(watch_fill && reading && read_sid == watch_sid &&
                                           read_rec[0] == watch_slot &&
                                           watch_block <= read_last));

`ifdef MZ_FV_COVER
  // Reach of the bounded run
  logic [1:0] watch_fills;

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_fills <= '0;
    end else if (watch_fill && watch_fills != '1) begin
      watch_fills <= watch_fills + 1'b1;
    end
  end

  c_read_held :
  cover property (@(posedge clk) !rst && watch_read && read_given);

  c_read_rebuilt :
  cover property (@(posedge clk) !rst && watch_read && watch_fills == 2'd2);

  c_extend_under_fire :
  cover property (@(posedge clk) !rst && watch_fill && reading && read_sid == watch_sid &&
                  read_rec[0] == watch_slot && watch_block > read_last);
`endif
endmodule
