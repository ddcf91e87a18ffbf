// Resend reader: DDR reads into slot buffers and the aligned payload stream

module mz_rtx_rd
  import mz_pkg::*;
#(
    parameter int unsigned Sessions = CfgSessions,
    parameter int unsigned Slots = 2,
    // Lines per slot cover a 1,460-byte segment at any offset; a power of
    // two keeps the slot address a concatenation
    parameter int unsigned SlotLines = 128,
    parameter int unsigned MaxOutstanding = 16,
    // A first burst this long is started on at once
    parameter int unsigned MinFirstBurst = 21
) (
    input logic clk,
    input logic rst,

    // Resend requests
    input logic req_valid,
    output logic req_ready,
    input sid_t req_sid,
    // Sessions stopped for their handback
    input logic [Sessions-1:0] stop,

    // Head descriptors and written-through points
    input logic [Sessions-1:0] head_valid,
    input seq_t head_seq[Sessions],
    input logic [15:0] head_len[Sessions],
    input logic [15:0] head_sum[Sessions],
    input seq_t wt_seq[Sessions],
    input seq_t acked[Sessions],
    input logic [Sessions-1:0] head_settling,
    input logic [Sessions-1:0][DdrAddrW-1:0] ring_base,
    input logic [Sessions-1:0][DdrAddrW-1:0] ring_mask,

    // DDR read channels
    output logic [DdrIdW-1:0] arid,
    output logic [DdrAddrW-1:0] araddr,
    output logic [7:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic arvalid,
    input logic arready,
    input logic [DdrIdW-1:0] rid,
    input logic [DdrDataW-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    output logic rready,

    mz_resend_if.src resend,

    output logic err_valid,
    output sid_t err_sid,

    // Sessions whose ring lines a read still needs
    output logic [Sessions-1:0] rd_hold
);
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned SidIdxW = (Sessions > 1) ? $clog2(Sessions) : 1;
  localparam int unsigned LineIdxW = $clog2(SlotLines + 1);
  localparam int unsigned LineAddrW = $clog2(SlotLines);
  localparam int unsigned RamDepth = Slots * SlotLines;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned OutW = $clog2(MaxOutstanding + 1);
  localparam int unsigned TrackW = SlotW + LineAddrW;
  localparam int unsigned LineBytes = DdrDataW / 8;
  localparam int unsigned PageLines = 256;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'b100;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  logic [Slots-1:0] busy;
  logic [Slots-1:0] failed;
  logic [Slots-1:0] rdy_sent;
  logic [Slots-1:0] dropped;
  logic [Slots-1:0] reading;
  logic [Slots-1:0] wait_full;
  sid_t slot_sid[Slots];
  seq_t slot_seq[Slots];
  logic [15:0] slot_len[Slots];
  logic [15:0] slot_sum[Slots];
  logic [LineIdxW-1:0] lines_total[Slots];
  logic [LineIdxW-1:0] lines_rcvd[Slots];
  logic [LineIdxW-1:0] ready_at[Slots];

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  logic free_found;
  logic [SlotW-1:0] free_slot;
  logic req_fire;
  logic req_alloc;
  seq_t req_seq;
  logic [15:0] req_len;
  logic [Slots-1:0] sizing;
  logic [LineIdxW-1:0] size_total[Slots];
  logic [LineIdxW-1:0] size_ready_at[Slots];
  logic aq_full;
  logic aq_empty;
  logic [SlotW-1:0] aq_slot;
  logic aq_pop;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!busy[i]) begin
        free_found = 1'b1;
        free_slot  = SlotW'(i);
      end
    end
  end

  // Hold a request while an acknowledgment is still moving the head, so that
  // the oldest unacknowledged segment is the one read
  assign req_ready = free_found && !aq_full && !head_settling[req_sid];
  assign req_fire  = req_valid && req_ready;
  // A stopped session takes no new read, so its handback waits for reads already taken only
  assign req_alloc = req_fire && head_valid[req_sid] && !stop[req_sid];
  assign req_seq   = head_seq[req_sid];
  assign req_len   = head_len[req_sid];

  // Lines of a slot's segment, of its first page, and where its last burst
  // starts, formed the cycle after the slot is taken
  for (genvar i = 0; i < Slots; i++) begin : g_size
    logic [8:0] page_lines;
    logic [LineIdxW-1:0] first;
    logic [LineIdxW-1:0] last_start;

    assign size_total[i] = LineIdxW'((20'(slot_seq[i][3:0]) + 20'(slot_len[i]) + 20'd15) >> 4);
    assign page_lines = 9'(PageLines) - 9'(slot_seq[i][11:4]);
    assign first = (10'(page_lines) < 10'(size_total[i])) ? LineIdxW'(page_lines) : size_total[i];
    // A segment of at most 1,460 bytes crosses at most one 4 KiB boundary
    assign last_start = (first == size_total[i]) ? '0 : LineIdxW'(page_lines);
    assign size_ready_at[i] = (first >= LineIdxW'(MinFirstBurst) || first == size_total[i]) ?
        LineIdxW'(1) : last_start + 1'b1;
  end

  // Slots waiting for their reads, in allocation order

  mz_fifo #(
      .Width(SlotW),
      .Depth(Slots)
  ) u_aq (
      .clk  (clk),
      .rst  (rst),
      .push (req_alloc),
      .wdata(free_slot),
      .pop  (aq_pop),
      .rdata(aq_slot),
      .empty(aq_empty),
      .full (aq_full),
      .count()
  );

  // ---------------------------------------------------------------------------
  // Read bursts
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_WAIT_WT,
    RD_BURST,
    RD_ADDR
  } rd_state_e;

  rd_state_e rd_state;
  logic [SlotW-1:0] cur_slot;
  sid_t cur_sid;
  logic [DdrAddrW-1:0] cur_off;
  logic [DdrAddrW-1:0] cur_base;
  logic [DdrAddrW-1:0] cur_mask;
  logic [15:0] cur_left;
  logic [LineAddrW-1:0] cur_line;
  seq_t cur_end;
  seq_t cur_wt;
  seq_t cur_acked;
  logic cur_fresh;
  logic cur_stop;
  logic [15:0] take_q;
  seq_t wt_gap;
  seq_t ack_gap;
  logic rd_drop;
  logic [12:0] to_page;
  logic [15:0] take_bytes;
  logic page_short;
  logic [7:0] page_arlen;
  logic [8:0] left_lines;
  logic [7:0] left_arlen;
  logic [OutW-1:0] outstanding;
  logic ar_fire;
  logic r_fire;
  logic track_full;
  logic track_empty;
  logic [TrackW-1:0] track_rdata;
  logic [LineAddrW-1:0] r_line;

  // Add a length to a sequence number by carry select, because a 32-bit ripple
  // add behind the slot pick leaves no slack
  function automatic seq_t end_of(seq_t seq, logic [15:0] len);
    logic [16:0] lower;
    logic [15:0] upper_carry;
    lower = 17'(seq[15:0]) + 17'(len);
    upper_carry = seq[31:16] + 16'd1;
    return {lower[16] ? upper_carry : seq[31:16], lower[15:0]};
  endfunction

  // The session's points are registered before the compare, so the first
  // cycle of a wait still shows the previous session and is skipped
  always_ff @(posedge clk) begin
    cur_wt <= wt_seq[cur_sid];
    cur_acked <= acked[cur_sid];
    cur_stop <= stop[cur_sid];
    cur_fresh <= aq_pop;
  end

  assign wt_gap  = cur_wt - cur_end;
  assign ack_gap = cur_acked - cur_end;
  // A segment acknowledged while its read waits is dropped, because its ring
  // bytes may already hold newer data. So is the segment of a stopped session,
  // whose failed write would otherwise hold the read and the handback forever.
  assign rd_drop = (rd_state == RD_WAIT_WT) && !cur_fresh && (!ack_gap[SeqW-1] || cur_stop);
  // Step the offset by carry select, because a 40-bit ripple add leaves the
  // cursor short of slack
  logic [16:0] off_low;
  logic [DdrAddrW-17:0] off_high_carry;
  logic [DdrAddrW-1:0] off_next;

  assign off_low = 17'(cur_off[15:0]) + 17'(take_q);
  assign off_high_carry = cur_off[DdrAddrW-1:16] + 1'b1;
  assign off_next = {off_low[16] ? off_high_carry : cur_off[DdrAddrW-1:16], off_low[15:0]};

  assign to_page = 13'd4096 - {1'b0, cur_off[11:0]};
  assign page_short = {3'b000, to_page} < cur_left;
  assign take_bytes = page_short ? {3'b000, to_page} : cur_left;

  // Size the burst to the page end and to the segment end, then pick. The
  // page burst ends on a line boundary, so its length is the inverted line.
  assign page_arlen = ~cur_off[11:4];
  assign left_lines = 9'((17'(cur_off[3:0]) + 17'(cur_left) + 17'd15) >> 4);
  assign left_arlen = 8'(left_lines - 1'b1);
  assign ar_fire = arvalid && arready;
  assign aq_pop = (rd_state == RD_IDLE) && !aq_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_state <= RD_IDLE;
      arvalid  <= 1'b0;
    end else begin
      case (rd_state)
        RD_IDLE: begin
          if (!aq_empty) begin
            rd_state <= RD_WAIT_WT;
          end
        end
        // Never read a segment before DDR has acknowledged its writes
        RD_WAIT_WT: begin
          if (rd_drop) begin
            rd_state <= RD_IDLE;
          end else if (!cur_fresh && !wt_gap[SeqW-1]) begin
            rd_state <= RD_BURST;
          end
        end
        RD_BURST: begin
          if (outstanding < OutW'(MaxOutstanding) && !track_full) begin
            arvalid  <= 1'b1;
            rd_state <= RD_ADDR;
          end
        end
        RD_ADDR: begin
          if (ar_fire) begin
            arvalid  <= 1'b0;
            rd_state <= (cur_left == take_q) ? RD_IDLE : RD_BURST;
          end
        end
        default: rd_state <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (aq_pop) begin
      cur_slot <= aq_slot;
      cur_sid  <= slot_sid[aq_slot];
      cur_base <= ring_base[slot_sid[aq_slot]];
      cur_mask <= ring_mask[slot_sid[aq_slot]];
      cur_off  <= DdrAddrW'(slot_seq[aq_slot]) & ring_mask[slot_sid[aq_slot]];
      cur_left <= slot_len[aq_slot];
      cur_end  <= end_of(slot_seq[aq_slot], slot_len[aq_slot]);
      cur_line <= '0;
    end else if (rd_state == RD_BURST) begin
      araddr <= cur_base | {cur_off[DdrAddrW-1:4], 4'h0};
      arlen  <= page_short ? page_arlen : left_arlen;
      take_q <= take_bytes;
    end else if (ar_fire) begin
      cur_off  <= off_next & cur_mask;
      cur_left <= cur_left - take_q;
      cur_line <= cur_line + LineAddrW'(arlen) + 1'b1;
    end
  end

  assign arid = '0;
  assign arsize = Size16;
  assign arburst = BurstIncr;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutW'(ar_fire) - OutW'(r_fire && rlast);
    end
  end

  mz_fifo #(
      .Width(TrackW),
      .Depth(MaxOutstanding)
  ) u_track (
      .clk  (clk),
      .rst  (rst),
      .push (ar_fire),
      .wdata({cur_slot, cur_line}),
      .pop  (r_fire && rlast),
      .rdata(track_rdata),
      .empty(track_empty),
      .full (track_full),
      .count()
  );

  // ---------------------------------------------------------------------------
  // Read data into the slots
  // ---------------------------------------------------------------------------

  logic [SlotW-1:0] r_slot;
  logic [LineAddrW-1:0] r_base;
  logic [LineAddrW-1:0] r_beat;

  assign rready = !track_empty;
  assign r_fire = rvalid && rready;
  assign {r_slot, r_base} = track_rdata;
  assign r_line = r_base + r_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      r_beat <= '0;
    end else if (r_fire) begin
      r_beat <= rlast ? '0 : r_beat + 1'b1;
    end
  end

  logic [RamAddrW-1:0] ram_waddr;
  logic [RamAddrW-1:0] ram_raddr;
  logic ram_re;
  logic [DdrDataW-1:0] ram_rdata;
  logic wr_valid;
  logic [SlotW-1:0] wr_slot;
  logic [DdrDataW-1:0] wr_data;

  // Register read data on its way into the slot RAM; a line counts as
  // received once it is written
  always_ff @(posedge clk) begin
    if (rst) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      wr_slot   <= r_slot;
      ram_waddr <= RamAddrW'({r_slot, r_line});
      wr_data   <= rdata;
    end
  end

  mz_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DdrDataW)
  ) u_slots (
      .clk(clk),
      .we(wr_valid),
      .waddr(ram_waddr),
      .wdata(wr_data),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Aligned payload stream for the frame builder
  // ---------------------------------------------------------------------------

  logic out_active;
  logic [SlotW-1:0] out_slot;
  logic [LineIdxW-1:0] fetch_line;
  logic fetch_pending;
  logic [1:0] held;
  logic [2:0][DdrDataW-1:0] held_line;
  logic [4:0] byte_pos;
  logic [15:0] bytes_left;
  logic need_second;
  logic beat_ok;
  logic beat_fire;
  logic dry_now;
  logic drop_line;
  logic cut_short;
  logic [1:0] held_after_drop;
  logic [2*DdrDataW-1:0] pair;
  logic [5:0] pos_after;
  logic [4:0] pos_fired;
  logic [15:0] left_fired;

  // Whether the next beat reaches into a second held line
  function automatic logic needs_two_lines(input logic [4:0] pos, input logic [15:0] left);
    return (pos + ((left < 16'd8) ? 5'(left) : 5'd8)) > 5'(LineBytes);
  endfunction
  assign beat_ok = out_active && bytes_left != 16'd0 && held != 2'd0 &&
      (!need_second || held >= 2'd2);
  // The slot has run dry when the next beat waits for a line DDR has not sent
  assign dry_now = out_active && bytes_left != 16'd0 && !beat_ok && !fetch_pending &&
      fetch_line >= lines_rcvd[out_slot];

  assign pair = {held_line[1], held_line[0]};
  assign resend.data_valid = beat_ok;
  assign resend.data = MacDataW'(pair >> (8 * byte_pos));
  assign resend.keep = (bytes_left >= 16'd8) ? 8'hff : 8'((9'd1 << bytes_left[3:0]) - 1'b1);
  assign resend.last = bytes_left <= 16'd8;
  assign resend.dry = dry_now;
  assign beat_fire = beat_ok && resend.data_ready;

  assign pos_after = 6'(byte_pos) + 6'd8;
  assign pos_fired = (pos_after >= 6'(LineBytes)) ? 5'(pos_after - 6'(LineBytes)) : 5'(pos_after);
  assign left_fired = (bytes_left > 16'd8) ? bytes_left - 16'd8 : 16'd0;
  assign drop_line = beat_fire && pos_after >= 6'(LineBytes);

  // The frame builder may end the frame in the cycle that takes the last
  // beat, so count that beat before calling the frame short
  assign cut_short = bytes_left != 16'd0 && !(beat_fire && resend.last);
  assign held_after_drop = held - 2'(drop_line);
  assign ram_re = out_active && (3'(held_after_drop) + 3'(fetch_pending)) < 3'd3 &&
      fetch_line < lines_total[out_slot] && fetch_line < lines_rcvd[out_slot];
  assign ram_raddr = RamAddrW'({out_slot, fetch_line[LineAddrW-1:0]});

  always_ff @(posedge clk) begin
    if (rst) begin
      out_active <= 1'b0;
      fetch_pending <= 1'b0;
      held <= 2'd0;
    end else begin
      fetch_pending <= ram_re;
      if (resend.rd_start) begin
        out_active <= 1'b1;
        held <= 2'd0;
      end else if (resend.rd_done) begin
        out_active <= 1'b0;
        held <= 2'd0;
      end else begin
        if (beat_fire && resend.last) begin
          out_active <= 1'b0;
        end
        held <= held_after_drop + 2'(fetch_pending);
      end
    end
  end

  // Keep the two-line test in a register, ahead of the beat that needs it,
  // because the beat handshake steers every held line
  always_ff @(posedge clk) begin
    if (resend.rd_start) begin
      out_slot <= resend.rd_slot[SlotW-1:0];
      fetch_line <= '0;
      byte_pos <= {1'b0, slot_seq[resend.rd_slot[SlotW-1:0]][3:0]};
      bytes_left <= slot_len[resend.rd_slot[SlotW-1:0]];
      need_second <= needs_two_lines(
          {1'b0, slot_seq[resend.rd_slot[SlotW-1:0]][3:0]}, slot_len[resend.rd_slot[SlotW-1:0]]
      );
    end else begin
      if (ram_re) begin
        fetch_line <= fetch_line + 1'b1;
      end
      if (beat_fire) begin
        bytes_left  <= left_fired;
        byte_pos    <= pos_fired;
        need_second <= needs_two_lines(pos_fired, left_fired);
      end
      if (drop_line) begin
        held_line[0] <= held_line[1];
        held_line[1] <= held_line[2];
      end
      if (fetch_pending) begin
        held_line[held_after_drop] <= ram_rdata;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readiness to the session table
  // ---------------------------------------------------------------------------

  logic [Slots-1:0] presentable;
  logic present_found;
  logic [SlotW-1:0] present_slot;
  logic [SlotW-1:0] shown_slot;

  for (genvar i = 0; i < Slots; i++) begin : g_present
    assign presentable[i] = busy[i] && !failed[i] && !rdy_sent[i] && !reading[i] &&
        (wait_full[i] ? lines_rcvd[i] == lines_total[i] : lines_rcvd[i] >= ready_at[i]);
  end

  always_comb begin
    present_found = 1'b0;
    present_slot  = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (presentable[i]) begin
        present_found = 1'b1;
        present_slot  = SlotW'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      resend.rdy_valid <= 1'b0;
    end else if (resend.rdy_valid) begin
      if (resend.rdy_ready) begin
        resend.rdy_valid <= 1'b0;
      end
    end else if (present_found) begin
      resend.rdy_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!resend.rdy_valid && present_found) begin
      shown_slot <= present_slot;
      resend.rdy_sid <= slot_sid[present_slot];
      resend.rdy_seq <= slot_seq[present_slot];
      resend.rdy_len <= slot_len[present_slot];
      resend.rdy_sum <= slot_sum[present_slot];
      resend.rdy_slot <= 4'(present_slot);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------

  logic [Slots-1:0] slot_done;
  logic [Slots-1:0] drop_q;

  // Register the scheduler's drops by slot
  always_ff @(posedge clk) begin
    if (rst) begin
      drop_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        drop_q[i] <= resend.drop_valid && resend.drop_slot == 4'(i);
      end
    end
  end

  // A failed slot that is on offer, or taken and not yet started or dropped, is
  // kept, because the scheduler still names it and a new read must not take it
  for (genvar i = 0; i < Slots; i++) begin : g_done
    assign slot_done[i] = (dropped[i] || (failed[i] && !rdy_sent[i] &&
        !(resend.rdy_valid && shown_slot == SlotW'(i)))) && lines_rcvd[i] == lines_total[i];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      failed <= '0;
      rdy_sent <= '0;
      dropped <= '0;
      reading <= '0;
      wait_full <= '0;
      err_valid <= 1'b0;
      for (int i = 0; i < Slots; i++) begin
        lines_rcvd[i] <= '0;
      end
    end else begin
      err_valid <= 1'b0;
      for (int i = 0; i < Slots; i++) begin
        if (req_alloc && free_slot == SlotW'(i)) begin
          busy[i] <= 1'b1;
          failed[i] <= 1'b0;
          rdy_sent[i] <= 1'b0;
          dropped[i] <= 1'b0;
          reading[i] <= 1'b0;
          wait_full[i] <= 1'b0;
          lines_rcvd[i] <= '0;
        end else begin
          if (wr_valid && wr_slot == SlotW'(i)) begin
            lines_rcvd[i] <= lines_rcvd[i] + 1'b1;
          end
          if (r_fire && r_slot == SlotW'(i)) begin
            if (rresp != 2'b00 && !failed[i]) begin
              failed[i] <= 1'b1;
              err_valid <= 1'b1;
            end
          end
          if (resend.rdy_valid && resend.rdy_ready && shown_slot == SlotW'(i)) begin
            rdy_sent[i] <= 1'b1;
          end
          // A resend dropped for its stopped session frees the slot once its lines are in,
          // because no read of the slot will follow
          if (drop_q[i]) begin
            dropped[i] <= 1'b1;
          end
          if (resend.rd_start && resend.rd_slot[SlotW-1:0] == SlotW'(i)) begin
            reading[i] <= 1'b1;
          end
          // A read that ran dry is offered again once the slot is full
          if (resend.rd_done && reading[i] && out_slot == SlotW'(i)) begin
            reading[i] <= 1'b0;
            // A frame that ended before its last byte ran dry
            if (cut_short) begin
              rdy_sent[i]  <= 1'b0;
              wait_full[i] <= 1'b1;
            end else begin
              busy[i] <= 1'b0;
            end
          end
          if (slot_done[i] && !reading[i]) begin
            busy[i] <= 1'b0;
          end
          if (rd_drop && cur_slot == SlotW'(i)) begin
            busy[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Hold a session's ring space from allocation until every line is back
  always_comb begin
    rd_hold = '0;
    for (int i = 0; i < Slots; i++) begin
      if (busy[i] && lines_rcvd[i] != lines_total[i]) begin
        rd_hold[slot_sid[i][SidIdxW-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sizing <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        sizing[i] <= req_alloc && free_slot == SlotW'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire && rresp != 2'b00) begin
      err_sid <= slot_sid[r_slot];
    end
    for (int i = 0; i < Slots; i++) begin
      if (req_alloc && free_slot == SlotW'(i)) begin
        slot_sid[i] <= req_sid;
        slot_seq[i] <= req_seq;
        slot_len[i] <= req_len;
        slot_sum[i] <= head_sum[req_sid];
        // Hold the slot unready and its ring space held until it is sized
        lines_total[i] <= '1;
        ready_at[i] <= '1;
      end else if (sizing[i]) begin
        lines_total[i] <= size_total[i];
        ready_at[i] <= size_ready_at[i];
      end
    end
  end
endmodule
