// Keystream buffer for the next two records of every TLS session

// Each session has two slots, record r in slot r[0], each holding E_K(J0) and
// the keystream of counters 2 up to 18. A rebuild writes the blocks up to its
// session's span, the last block of its longest loaded template. A slot
// waiting for its rebuild is marked pending, and the rebuild of a record given
// to a fire is also held until the frame builder has read that frame's last
// payload byte. The pipeline cannot stall, so the hold keeps the rebuild from
// starting rather than holding its writes. The fire port always wins the read
// port over the precompute port.
//
// A span that grows extends every slot of the session that is not pending.
// The extension writes only the blocks past the slot's old span, for the
// record already in the slot, and announces no clear. A fire in flight reads
// only blocks of a template that its slot already covered, so the extension
// never writes a block that a fire can read.
module mz_aes_ksbuf
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1,
    localparam int unsigned Slots = KsSlots * CfgSessions,
    localparam int unsigned SlotW = SessW + 1,
    localparam int unsigned Depth = KsBlocksPerRecord * (1 << SlotW),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk,
    input logic rst,

    input logic [CfgSessions-1:0] sess_active,
    input gen_t [CfgSessions-1:0] sess_gen,

    // Install: build records start_rec and start_rec + 1
    input logic start_valid,
    output logic start_ready,
    input logic [SessW-1:0] start_sid,
    input rec_t start_rec,

    // Handback
    input logic drop,
    input logic [SessW-1:0] drop_sid,

    // Template loads
    input logic load,
    input logic [SessW-1:0] load_sid,
    input logic [TmplLenW-1:0] load_len,

    mz_rec_if.dst rec,

    // Rebuild handed to the scheduler; rb_rec follows a cycle after the take
    output logic rb_valid,
    input logic rb_ready,
    output sid_t rb_sid,
    output logic rb_slot,
    output rec_t rb_rec,
    output ks_block_t rb_first,
    output ks_block_t rb_last,

    // Rebuilt blocks from the pipeline
    input logic wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Kind and key size of the tag are not needed past the pipeline
    input blk_tag_t wr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input block_t wr_data,
    input rec_t wr_rec,

    mz_ks_rd_if.src ks_fire,
    mz_ks_rd_if.src ks_pre
);
  logic [Slots-1:0] pending;
  logic [Slots-1:0] hold;
  logic [Slots-1:0] short_slots;
  logic [Slots-1:0] ready_slots;
  logic [Slots-1:0] from_pointer;
  logic [Slots-1:0] above;
  logic [SlotW-1:0] pick;
  logic pick_any;
  logic [SlotW-1:0] pick_q;
  logic pick_valid_q;
  logic take;
  logic take_full;

  ks_block_t [CfgSessions-1:0] span;
  ks_block_t [Slots-1:0] slot_last;
  logic [Slots-1:0] slot_live;
  logic load_q;
  logic [SessW-1:0] load_sid_q;
  ks_block_t load_last_q;

  logic [SlotW-1:0] give_slot;
  logic [SlotW-1:0] start_slot;
  logic [SlotW-1:0] start_other;
  rec_t [KsSlots-1:0] rec_rdata;
  logic take_slot_q;

  logic write_ok;
  logic write_q;
  logic [AddrW-1:0] waddr_q;
  block_t wdata_q;
  logic built_q;
  sid_t built_sid_q;
  logic built_slot_q;
  rec_t built_rec_q;
  sid_t fill_sid_q;
  logic fill_slot_q;
  rec_t fill_rec_q;
  ks_block_t fill_block_q;
  logic clear_q;
  sid_t clear_sid_q;
  logic clear_slot_q;
  logic rd_fire;
  logic rd_pre;
  logic [AddrW-1:0] rd_addr;
  block_t rd_data;
  logic [KsReadLatency-1:0] fire_pipe;
  logic [KsReadLatency-1:0] pre_pipe;

  assign give_slot   = {SessW'(rec.give_sid), rec.give_rec[0]};
  assign start_slot  = {start_sid, start_rec[0]};
  assign start_other = {start_sid, !start_rec[0]};

  // An install writes both record numbers, in a cycle without a give
  assign start_ready = !rec.give;

  // Lowest set bit, in groups of eight and then over the groups
  function automatic logic [SlotW-1:0] first_set(input logic [Slots-1:0] bits);
    localparam int unsigned Groups = (Slots + 7) / 8;
    logic [Groups-1:0] group_any;
    logic [Groups-1:0][2:0] group_first;
    logic [SlotW-1:0] result;
    for (int group = 0; group < Groups; group++) begin
      group_any[group]   = 1'b0;
      group_first[group] = '0;
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (group * 8 + bit_index < Slots && bits[group*8+bit_index]) begin
          group_any[group]   = 1'b1;
          group_first[group] = 3'(bit_index);
        end
      end
    end
    result = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        result = SlotW'(group * 8 + int'(group_first[group]));
      end
    end
    return result;
  endfunction

  // Slots rebuilt since their session's install, to less than its span
  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      short_slots[i] = slot_live[i] && sess_active[i/2] && !pending[i] && slot_last[i] < span[i/2];
    end
  end

  // Round-robin pick of a pending slot that is not held, or of a short slot.
  // Both searches run side by side and the wrap only chooses between their
  // results. The slots at and above the pointer are kept as a registered
  // mask, decoded from the pick when it is taken.
  assign ready_slots = (pending & ~hold) | short_slots;
  assign above = ready_slots & from_pointer;

  assign pick_any = (ready_slots != '0);
  assign pick = (above != '0) ? first_set(above) : first_set(ready_slots);

  // Register the pick and check it again when it is taken
  always_ff @(posedge clk) begin
    if (rst) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      pick_valid_q <= pick_any;
      pick_q <= pick;
    end
  end

  // A give in the cycle of an extension's take writes the record table a
  // cycle later, so the extension still reads the record in the slot
  assign take_full = pending[pick_q];

  assign rb_valid = pick_valid_q && ready_slots[pick_q];
  assign rb_sid = sid_t'(pick_q[SlotW-1:1]);
  assign rb_slot = pick_q[0];
  assign rb_first = take_full ? '0 : slot_last[pick_q] + 1'b1;
  assign rb_last = span[pick_q[SlotW-1:1]];
  assign take = rb_valid && rb_ready;

  // Last block of each session's rebuilds: J0, then the body and content type
  // byte of its longest template. The span only grows, because a template
  // stays bound to its session across installs and can be armed again
  // without a load.
  always_ff @(posedge clk) begin
    if (rst) begin
      load_q <= 1'b0;
    end else begin
      load_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    load_sid_q  <= load_sid;
    load_last_q <= ks_block_t'((32'(load_len) + 32'd16) >> 4);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < CfgSessions; s++) begin
        span[s] <= ks_block_t'(1);
      end
    end else if (load_q && load_last_q > span[load_sid_q]) begin
      span[load_sid_q] <= load_last_q;
    end
  end

  // Last block written or being written into each slot. Only a slot that a
  // rebuild has taken since the install is extended, so that nothing extends
  // a slot before the install's own rebuild.
  always_ff @(posedge clk) begin
    if (take) begin
      slot_last[pick_q] <= rb_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_live <= '0;
    end else begin
      if (take && take_full) begin
        slot_live[pick_q] <= 1'b1;
      end
      if (drop) begin
        slot_live[{drop_sid, 1'b0}] <= 1'b0;
        slot_live[{drop_sid, 1'b1}] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      from_pointer <= '1;
    end else if (take) begin
      for (int i = 0; i < Slots; i++) begin
        from_pointer[i] <= SlotW'(i) >= SlotW'(pick_q + 1'b1);
      end
    end
  end

  // Pending and hold flags
  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
      hold <= '0;
    end else begin
      if (take) begin
        pending[pick_q] <= 1'b0;
      end
      if (rec.read_done) begin
        hold[{SessW'(rec.read_done_sid), 1'b0}] <= 1'b0;
        hold[{SessW'(rec.read_done_sid), 1'b1}] <= 1'b0;
      end
      if (rec.give && sess_active[SessW'(rec.give_sid)]) begin
        pending[give_slot] <= 1'b1;
        if (rec.give_hold) begin
          hold[give_slot] <= 1'b1;
        end
      end
      if (start_valid && start_ready) begin
        pending[start_slot] <= 1'b1;
        pending[start_other] <= 1'b1;
        hold[start_slot] <= 1'b0;
        hold[start_other] <= 1'b0;
      end
      if (drop) begin
        pending[{drop_sid, 1'b0}] <= 1'b0;
        pending[{drop_sid, 1'b1}] <= 1'b0;
        hold[{drop_sid, 1'b0}] <= 1'b0;
        hold[{drop_sid, 1'b1}] <= 1'b0;
      end
    end
  end

  // Record to build next in each slot. Each write is registered before the
  // table with its record number and the amount to add, and the addition is
  // made behind the register, off the ports. A take of the same entry in
  // that cycle would miss the write, so the take forwards it instead.
  logic [KsSlots-1:0] rec_we_q;
  logic [KsSlots-1:0][SessW-1:0] rec_waddr_q;
  rec_t [KsSlots-1:0] rec_base_q;
  logic [KsSlots-1:0][1:0] rec_add_q;
  rec_t [KsSlots-1:0] rec_wdata;
  logic forward_q;
  rec_t forward_rec_q;

  for (genvar s = 0; s < KsSlots; s++) begin : g_rec
    logic we;
    logic [SessW-1:0] waddr;
    rec_t base;
    logic [1:0] add;

    always_comb begin
      we = 1'b0;
      waddr = start_sid;
      base = start_rec;
      add = (start_rec[0] == 1'(s)) ? 2'd0 : 2'd1;
      if (rec.give && rec.give_rec[0] == 1'(s)) begin
        we = 1'b1;
        waddr = SessW'(rec.give_sid);
        base = rec.give_rec;
        add = 2'd2;
      end else if (start_valid && start_ready) begin
        we = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        rec_we_q[s] <= 1'b0;
      end else begin
        rec_we_q[s] <= we;
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        rec_waddr_q[s] <= waddr;
        rec_base_q[s]  <= base;
        rec_add_q[s]   <= add;
      end
    end

    assign rec_wdata[s] = rec_base_q[s] + rec_t'(rec_add_q[s]);

    mz_ram_1r1w #(
        .Depth(CfgSessions),
        .Width(RecW)
    ) u_rec (
        .clk(clk),
        .we(rec_we_q[s]),
        .waddr(rec_waddr_q[s]),
        .wdata(rec_wdata[s]),
        .re(take),
        .raddr(pick_q[SlotW-1:1]),
        .rdata(rec_rdata[s])
    );
  end

  always_ff @(posedge clk) begin
    if (take) begin
      take_slot_q <= pick_q[0];
      forward_q <= rec_we_q[pick_q[0]] && (rec_waddr_q[pick_q[0]] == pick_q[SlotW-1:1]);
      forward_rec_q <= rec_wdata[pick_q[0]];
    end
  end

  assign rb_rec = forward_q ? forward_rec_q : rec_rdata[take_slot_q];

  // Tell the readers that a slot is being rewritten. An extension keeps the
  // record and the blocks already written, so it clears nothing.
  always_ff @(posedge clk) begin
    if (rst) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= take && take_full;
    end
  end

  always_ff @(posedge clk) begin
    clear_sid_q  <= rb_sid;
    clear_slot_q <= rb_slot;
  end

  assign ks_fire.clear = clear_q;
  assign ks_fire.clear_sid = clear_sid_q;
  assign ks_fire.clear_slot = clear_slot_q;
  assign ks_pre.clear = clear_q;
  assign ks_pre.clear_sid = clear_sid_q;
  assign ks_pre.clear_slot = clear_slot_q;
  assign ks_fire.clear_rec = rb_rec;
  assign ks_pre.clear_rec = rb_rec;

  // Check the session generation, then write a cycle later
  assign write_ok = wr_valid && sess_active[SessW'(wr_tag.sid)]
      && sess_gen[SessW'(wr_tag.sid)] == wr_tag.gen;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_q <= 1'b0;
      built_q <= 1'b0;
    end else begin
      write_q <= write_ok;
      built_q <= write_ok && wr_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    waddr_q <= AddrW'({wr_tag.block, SessW'(wr_tag.sid), wr_tag.slot});
    wdata_q <= wr_data;
  end

  // Load the fill reports only with a block, so that synthesis keeps them
  // apart from the write address and its macro pin load
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      fill_sid_q   <= wr_tag.sid;
      fill_slot_q  <= wr_tag.slot;
      fill_rec_q   <= wr_rec;
      fill_block_q <= wr_tag.block;
    end
  end

  // Load the built record only with a last block, so that synthesis does not
  // merge built_sid_q with the write address and give the status ports the
  // load of the macro address pins
  always_ff @(posedge clk) begin
    if (wr_valid && wr_tag.last) begin
      built_sid_q  <= wr_tag.sid;
      built_slot_q <= wr_tag.slot;
      built_rec_q  <= wr_rec;
    end
  end

  assign ks_fire.built = built_q;
  assign ks_fire.built_sid = built_sid_q;
  assign ks_fire.built_slot = built_slot_q;
  assign ks_fire.built_rec = built_rec_q;
  assign ks_pre.built = built_q;
  assign ks_pre.built_sid = built_sid_q;
  assign ks_pre.built_slot = built_slot_q;
  assign ks_pre.built_rec = built_rec_q;

  // Announce every block written
  assign ks_fire.fill = write_q;
  assign ks_fire.fill_sid = fill_sid_q;
  assign ks_fire.fill_slot = fill_slot_q;
  assign ks_fire.fill_block = fill_block_q;
  assign ks_fire.fill_data = wdata_q;
  assign ks_fire.fill_rec = fill_rec_q;
  assign ks_pre.fill = write_q;
  assign ks_pre.fill_sid = fill_sid_q;
  assign ks_pre.fill_slot = fill_slot_q;
  assign ks_pre.fill_block = fill_block_q;
  assign ks_pre.fill_data = wdata_q;
  assign ks_pre.fill_rec = fill_rec_q;

  // Read port, fire first. The request is registered before the RAM and the
  // RAM output goes out unregistered, which keeps the read latency. Both
  // readers register the data on arrival.
  logic rd_en_q;
  logic [AddrW-1:0] rd_addr_q;

  assign rd_fire = ks_fire.req;
  assign rd_pre = ks_pre.req && !ks_fire.req;
  assign ks_fire.gnt = 1'b1;
  assign ks_pre.gnt = !ks_fire.req;
  assign rd_addr = rd_fire ? AddrW'({ks_fire.block, SessW'(ks_fire.sid), ks_fire.slot})
                           : AddrW'({ks_pre.block, SessW'(ks_pre.sid), ks_pre.slot});

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_fire || rd_pre;
    end
  end

  always_ff @(posedge clk) begin
    rd_addr_q <= rd_addr;
  end

  mz_ram_1r1w #(
      .Depth(Depth),
      .Width(BlockW)
  ) u_buffer (
      .clk(clk),
      .we(write_q),
      .waddr(waddr_q),
      .wdata(wdata_q),
      .re(rd_en_q),
      .raddr(rd_addr_q),
      .rdata(rd_data)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      fire_pipe <= '0;
      pre_pipe  <= '0;
    end else begin
      fire_pipe <= {fire_pipe[KsReadLatency-2:0], rd_fire};
      pre_pipe  <= {pre_pipe[KsReadLatency-2:0], rd_pre};
    end
  end

  assign ks_fire.rsp  = fire_pipe[KsReadLatency-1];
  assign ks_fire.data = rd_data;
  assign ks_pre.rsp   = pre_pipe[KsReadLatency-1];
  assign ks_pre.data  = rd_data;
endmodule
