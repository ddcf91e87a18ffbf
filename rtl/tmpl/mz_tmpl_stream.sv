// Patched payload stream

module mz_tmpl_stream
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,

    // Fire slots
    input logic alloc_valid,
    input logic [FireSlots-1:0] alloc_slot,
    input tmpl_t alloc_tmpl,
    input logic [TmplLenW-1:0] alloc_len,
    input logic fill_valid,
    input logic [FireSlots-1:0] fill_slot,
    input fire_slot_t fill_data,
    output logic slot_done,

    // Template rows, with a copy of the read enable for the address select
    output logic row_rd_en,
    output logic row_rd_pick,
    output logic [RowAddrW-1:0] row_rd_addr,
    input logic [RowW-1:0] row_rdata,

    // Payload
    output logic data_valid,
    input logic data_ready,
    input logic data_flush,
    output logic [MacDataW-1:0] data,
    output logic [MacDataW/8-1:0] keep,
    output logic last
);
  localparam int unsigned Lanes = MacDataW / 8;
  localparam int unsigned BeatsPerRow = RowBytes / Lanes;
  // Room for every row of both fires, so that the rows of a TLS fire's
  // patched blocks are read at once, ahead of the checksum beat
  localparam int unsigned RowFifoDepth = FireSlots * RowsPerTmpl;
  localparam int unsigned RowCountW = $clog2(RowFifoDepth + 1);
  // Field bytes padded to a power of two for the lane select
  localparam int unsigned FieldPad = 32;

  // Slot state
  logic [FireSlots-1:0] fetch_pending;
  logic [FireSlots-1:0] slot_ready;
  tmpl_t [FireSlots-1:0] slot_tmpl;
  logic [FireSlots-1:0][RowSelW:0] slot_rows;
  fire_slot_t slot_data[FireSlots];

  // Row fetch
  logic [FireSlots-1:0] fetch_slot;
  logic fetch_skip;
  logic [RowSelW-1:0] fetch_row;
  logic fetch_idx;
  logic read_inflight;
  logic [FireSlots-1:0] read_slot;
  logic [RowSelW-1:0] read_row;
  logic [RowSelW-1:0] head_row;
  logic [RowW-1:0] head_bytes;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic [RowCountW-1:0] fifo_count;

  // Beat pipeline
  logic advance;
  logic head_idx;
  logic head_go;
  logic [2:0] beat_idx;
  logic [7:0] head_pos;
  logic [TmplLenW-1:0] head_len;
  logic head_last;

  logic b1_valid;
  logic b1_slot;
  logic [7:0] b1_pos;
  logic [MacDataW-1:0] b1_data;
  logic [Lanes-1:0] b1_keep;
  logic b1_last;

  logic b2_valid;
  logic b2_slot;
  logic [MacDataW-1:0] b2_data;
  logic [Lanes-1:0] b2_keep;
  logic b2_last;
  logic out_valid;
  logic [MaxPatches-1:0][9:0] b2_end_dist;
  logic [MaxPatches-1:0][Lanes-1:0] b2_hit;
  logic out_slot;

  // Flushed payloads
  logic [FireSlots-1:0] dropping;
  logic [FireSlots-1:0] out_ptr;
  logic [FireSlots-1:0] flush_target;
  logic [FireSlots-1:0] drop_done;
  logic [FireSlots-1:0] dropping_next;
  logic [FireSlots-1:0] done_vec;
  logic [FireSlots-1:0] row_busy;
  logic [FireSlots-1:0] row_open;
  logic head_drop;

  // Row queues of the fire slots
  localparam int unsigned SlotRows = RowsPerTmpl;
  localparam int unsigned SlotCountW = $clog2(SlotRows + 1);

  logic [FireSlots-1:0] row_ptr;
  logic [FireSlots-1:0] slot_empty;
  logic [FireSlots-1:0][SlotCountW-1:0] slot_count;
  logic [RowW-1:0] slot_bytes[FireSlots];
  logic [RowSelW-1:0] slot_row[FireSlots];

  assign fetch_idx = fetch_slot[FireSlots-1];
  assign head_idx  = row_ptr[FireSlots-1];

  // Read the rows of each fire in turn while the row FIFO has room, and skip
  // the rows of a flushed fire. The room is judged a cycle ahead without the
  // pop of that cycle, so the read enable of the store comes from registers.
  logic room_q;
  logic room_next;
  logic [FireSlots-1:0] pending_next;
  logic [FireSlots-1:0] slot_next;

  assign room_next = (RowCountW'(fifo_count) + RowCountW'(read_inflight) + RowCountW'(row_rd_en)) <
      RowCountW'(RowFifoDepth);

  always_ff @(posedge clk) begin
    if (rst) begin
      room_q <= 1'b1;
    end else begin
      room_q <= room_next;
    end
  end

  assign fetch_skip  = |(fetch_pending & fetch_slot & dropping);
  assign row_rd_en   = |(fetch_pending & fetch_slot & ~dropping) && room_q;
  assign row_rd_addr = RowAddrW'({slot_tmpl[fetch_idx][DescAddrW-1:0], fetch_row});

  always_comb begin
    pending_next = fetch_pending;
    slot_next = fetch_slot;
    for (int s = 0; s < FireSlots; s++) begin
      if (alloc_valid && alloc_slot[s]) begin
        pending_next[s] = 1'b1;
      end else if (fetch_skip && fetch_slot[s]) begin
        pending_next[s] = 1'b0;
      end else if (row_rd_en && fetch_slot[s] &&
                   ({1'b0, fetch_row} == slot_rows[s] - (RowSelW + 1)'(1))) begin
        pending_next[s] = 1'b0;
      end
    end
    if (fetch_skip || (row_rd_en &&
        ({1'b0, fetch_row} == slot_rows[fetch_idx] - (RowSelW + 1)'(1)))) begin
      slot_next = {fetch_slot[FireSlots-2:0], fetch_slot[FireSlots-1]};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_pending <= '0;
      fetch_slot <= FireSlots'(1);
      fetch_row <= '0;
      read_inflight <= 1'b0;
    end else begin
      read_inflight <= row_rd_en;
      fetch_pending <= pending_next;
      fetch_slot <= slot_next;
      if (fetch_skip) begin
        fetch_row <= '0;
      end else if (row_rd_en) begin
        if ({1'b0, fetch_row} == slot_rows[fetch_idx] - (RowSelW + 1)'(1)) begin
          fetch_row <= '0;
        end else begin
          fetch_row <= fetch_row + 1'b1;
        end
      end
    end
  end

  // Keep a copy of the read enable's registers for the store's address
  // select. Synthesis would otherwise drive the address select and the
  // enable pins of every row macro from one net.
  (* keep *) logic [FireSlots-1:0] pick_pending;
  (* keep *) logic [FireSlots-1:0] pick_slot;
  (* keep *) logic [FireSlots-1:0] pick_dropping;
  (* keep *) logic pick_room;

  always_ff @(posedge clk) begin
    if (rst) begin
      pick_pending <= '0;
      pick_slot <= FireSlots'(1);
      pick_dropping <= '0;
      pick_room <= 1'b1;
    end else begin
      pick_pending <= pending_next;
      pick_slot <= slot_next;
      pick_dropping <= dropping_next;
      pick_room <= room_next;
    end
  end

  assign row_rd_pick = |(pick_pending & pick_slot & ~pick_dropping) && pick_room;

  always_ff @(posedge clk) begin
    for (int s = 0; s < FireSlots; s++) begin
      if (alloc_valid && alloc_slot[s]) begin
        slot_tmpl[s] <= alloc_tmpl;
        // An empty template still reads one row, so its single beat can end
        slot_rows[s] <= (alloc_len == '0) ? (RowSelW + 1)'(1) :
            (RowSelW + 1)'((alloc_len + TmplLenW'(RowBytes - 1)) >> $clog2(
            RowBytes
        ));
      end
    end
    if (row_rd_en) begin
      read_slot <= fetch_slot;
      read_row  <= fetch_row;
    end
  end

  assign fifo_push = read_inflight;

  // Rows queue by fire slot, and the stream reads the slots in allocation
  // order. A flushed slot's queue is held in reset, so that its rows go at
  // once and the next fire's first row is at the head in the cycle after.
  for (genvar g = 0; g < FireSlots; g++) begin : g_rows
    logic unused_full;

    mz_fifo #(
        .Width(RowW),
        .Depth(SlotRows)
    ) u_rows (
        .clk  (clk),
        .rst  (rst || dropping[g]),
        .push (fifo_push && read_slot[g]),
        .wdata(row_rdata),
        .pop  (fifo_pop && row_ptr[g]),
        .rdata(slot_bytes[g]),
        .empty(slot_empty[g]),
        .full (unused_full),
        .count(slot_count[g])
    );

    mz_fifo #(
        .Width(RowSelW),
        .Depth(SlotRows)
    ) u_row_tags (
        .clk  (clk),
        .rst  (rst || dropping[g]),
        .push (fifo_push && read_slot[g]),
        .wdata(read_row),
        .pop  (fifo_pop && row_ptr[g]),
        .rdata(slot_row[g]),
        .empty(),
        .full (),
        .count()
    );
  end

  always_comb begin
    fifo_count = '0;
    for (int g = 0; g < FireSlots; g++) begin
      fifo_count = fifo_count + RowCountW'(slot_count[g]);
    end
  end

  assign fifo_empty = slot_empty[head_idx];
  assign head_row   = slot_row[head_idx];
  assign head_bytes = slot_bytes[head_idx];

  // Move to the next slot after the last row of a fire, or past a flushed one
  always_ff @(posedge clk) begin
    if (rst) begin
      row_ptr <= FireSlots'(1);
    end else if (head_drop || (advance && head_go && head_last)) begin
      row_ptr <= {row_ptr[FireSlots-2:0], row_ptr[FireSlots-1]};
    end
  end

  // Mark the slots whose fire the row pointer has yet to pass. A fire can be
  // flushed after its last row has gone on, and the pointer can come round to
  // its slot again before the flush ends, so only an open slot is skipped.
  always_ff @(posedge clk) begin
    if (rst) begin
      row_open <= '0;
    end else begin
      for (int s = 0; s < FireSlots; s++) begin
        if (alloc_valid && alloc_slot[s]) begin
          row_open[s] <= 1'b1;
        end else if (row_ptr[s] && (head_drop || (advance && head_go && head_last))) begin
          row_open[s] <= 1'b0;
        end
      end
    end
  end

  // Slot contents arrive once the field values are final
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_ready <= '0;
    end else begin
      for (int s = 0; s < FireSlots; s++) begin
        if (fill_valid && fill_slot[s]) begin
          slot_ready[s] <= 1'b1;
        end else if (done_vec[s]) begin
          slot_ready[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < FireSlots; s++) begin
      if (fill_valid && fill_slot[s]) begin
        slot_data[s] <= fill_data;
      end
    end
  end

  // Track the oldest fire and drop the rest of its payload on a flush. A
  // fire still being dropped is passed over, so the flush takes the next one.
  assign flush_target = |(out_ptr & dropping) ? {out_ptr[FireSlots-2:0], out_ptr[FireSlots-1]} :
      out_ptr;

  assign dropping_next = (dropping & ~drop_done) | (data_flush ? flush_target : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_ptr  <= FireSlots'(1);
      dropping <= '0;
    end else begin
      if (slot_done) begin
        out_ptr <= {out_ptr[FireSlots-2:0], out_ptr[FireSlots-1]};
      end
      dropping <= dropping_next;
    end
  end

  // A flushed fire ends once its fields are in and none of its rows remain
  always_comb begin
    for (int s = 0; s < FireSlots; s++) begin
      row_busy[s] = fetch_pending[s] || (read_inflight && read_slot[s]) ||
          !slot_empty[s] || (b1_valid && (b1_slot == 1'(s))) ||
          (b2_valid && (b2_slot == 1'(s))) || (out_valid && (out_slot == 1'(s)));
      drop_done[s] = dropping[s] && out_ptr[s] && slot_ready[s] && !row_busy[s];
    end
  end

  assign data_valid = out_valid && !dropping[out_slot];

  // Stage 0: pick the next beat of the head row
  assign head_drop = dropping[head_idx] && row_open[head_idx];
  assign advance = !data_valid || data_ready;
  assign head_go = !fifo_empty && slot_ready[head_idx] && !dropping[head_idx];
  assign head_pos = {head_row, beat_idx, 3'b000};
  assign head_len = slot_data[head_idx].len;
  assign head_last = ({1'b0, head_pos} + TmplLenW'(Lanes) >= head_len);
  assign fifo_pop = advance && head_go && (head_last || (beat_idx == 3'(BeatsPerRow - 1)));

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_idx <= '0;
      b1_valid <= 1'b0;
    end else if (head_drop) begin
      beat_idx <= '0;
      if (advance || dropping[b1_slot]) begin
        b1_valid <= 1'b0;
      end
    end else if (advance) begin
      b1_valid <= head_go;
      if (head_go) begin
        beat_idx <= fifo_pop ? '0 : beat_idx + 3'd1;
      end
    end else if (dropping[b1_slot]) begin
      b1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      b1_slot <= head_idx;
      b1_pos  <= head_pos;
      b1_data <= head_bytes[beat_idx*MacDataW+:MacDataW];
      b1_last <= head_last;
      for (int l = 0; l < Lanes; l++) begin
        b1_keep[l] <= ({1'b0, head_pos} + TmplLenW'(l) < head_len);
      end
    end
  end

  // Stage 1: where each field falls in the beat
  always_ff @(posedge clk) begin
    if (rst) begin
      b2_valid <= 1'b0;
    end else if (advance) begin
      b2_valid <= b1_valid && !dropping[b1_slot];
    end else if (dropping[b2_slot]) begin
      b2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      b2_slot <= b1_slot;
      b2_data <= b1_data;
      b2_keep <= b1_keep;
      b2_last <= b1_last;
      for (int j = 0; j < MaxPatches; j++) begin
        b2_end_dist[j] <= {1'b0, slot_data[b1_slot].last[j]} - {2'b00, b1_pos};
        for (int l = 0; l < Lanes; l++) begin
          b2_hit[j][l] <= slot_data[b1_slot].patch_valid[j] &&
              ({1'b0, b1_pos} + 9'(l) >= slot_data[b1_slot].first[j]) &&
              ({1'b0, b1_pos} + 9'(l) <= slot_data[b1_slot].last[j]);
        end
      end
    end
  end

  // Stage 2: field bytes over the template bytes
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= b2_valid && !dropping[b2_slot];
    end else if (dropping[out_slot]) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int l = 0; l < Lanes; l++) begin
        logic [7:0] lane_byte;
        lane_byte = b2_data[l*8+:8];
        for (int j = 0; j < MaxPatches; j++) begin
          logic [4:0] index;
          logic [FieldPad*8-1:0] padded;
          index  = 5'(b2_end_dist[j] - 10'(l));
          padded = (FieldPad * 8)'(slot_data[b2_slot].value[j]);
          if (b2_hit[j][l]) begin
            lane_byte = padded[index*8+:8];
          end
        end
        data[l*8+:8] <= b2_keep[l] ? lane_byte : 8'h00;
      end
      keep <= b2_keep;
      last <= b2_last;
      out_slot <= b2_slot;
    end
  end

  always_comb begin
    for (int s = 0; s < FireSlots; s++) begin
      done_vec[s] = (data_valid && data_ready && last && (out_slot == 1'(s))) || drop_done[s];
    end
  end

  assign slot_done = |done_vec;
endmodule
