// RX and RX_RAW events from the receive FIFO

module mz_rx_deliver
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // One descriptor for every stored frame
    input logic desc_valid,
    input rx_desc_t desc_in,
    input logic [PendW-1:0] commit_beats,
    output logic desc_pop,

    // Receive FIFO
    output logic rd_en,
    output logic [RxPtrW-1:0] rd_addr,
    input logic [RxEntryW-1:0] rd_data,
    output logic release_valid,
    output logic [RxCountW-1:0] release_entries,

    // Beats promised to the event FIFO and not yet seen in its room
    output logic [PendW-1:0] pending_beats,

    mz_rxevt_if.src rxevt
);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OutW = EvtDataW + EvtDataW / 8 + 1;
  localparam int unsigned Bytes = EvtDataW / 8;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_HEAD,
    ST_DATA
  } state_e;

  typedef struct packed {
    logic [EvtDataW-1:0] data;
    logic [Bytes-1:0] keep;
    logic last;
  } out_beat_t;

  // Descriptor queue
  rx_desc_t desc;
  logic desc_empty;
  logic desc_full;
  logic [RxDescCountW-1:0] desc_count;

  mz_fifo #(
      .Width($bits(rx_desc_t)),
      .Depth(RxDescDepth)
  ) u_desc (
      .clk  (clk),
      .rst  (rst),
      .push (desc_valid),
      .wdata(desc_in),
      .pop  (desc_pop),
      .rdata(desc),
      .empty(desc_empty),
      .full (desc_full),
      .count(desc_count)
  );

  // Output queue in front of the event port
  out_beat_t out_in;
  out_beat_t out_head;
  logic out_push;
  logic out_pop;
  logic out_empty;
  logic out_full;
  logic [OutCountW-1:0] out_count;

  mz_fifo #(
      .Width(OutW),
      .Depth(OutDepth)
  ) u_out (
      .clk  (clk),
      .rst  (rst),
      .push (out_push),
      .wdata(out_in),
      .pop  (out_pop),
      .rdata(out_head),
      .empty(out_empty),
      .full (out_full),
      .count(out_count)
  );

  assign rxevt.tvalid = !out_empty;
  assign rxevt.tdata = out_head.data;
  assign rxevt.tkeep = out_head.keep;
  assign rxevt.tlast = out_head.last;
  assign out_pop = rxevt.tvalid && rxevt.tready;

  // Event in progress
  state_e state;
  rx_event_t cur;
  logic [RxPtrW-1:0] frame_base;
  logic [RxPtrW-1:0] read_ptr;
  logic [OutBeatsW:0] reads_left;
  logic [OutBeatsW-1:0] beats_left;
  logic [OutBeatsW-1:0] out_beats;
  logic [4:0] last_bytes;
  logic read_inflight;
  logic have_prev;
  logic [RxEntryW-1:0] prev_entry;
  logic room;

  assign out_beats = OutBeatsW'((17'(cur.len) + 17'd15) >> 4);
  assign last_bytes = (cur.len[3:0] == 4'd0) ? 5'd16 : {1'b0, cur.len[3:0]};
  assign room = (out_count + OutCountW'(read_inflight)) < OutCountW'(OutDepth);

  assign desc_pop = (state == ST_IDLE) && !desc_empty;
  assign rd_en = (state == ST_DATA) && (reads_left != '0) && room;
  assign rd_addr = read_ptr;

  // Head beat
  evt_rx_t head;
  logic [OutBeatsW:0] event_beats;

  assign event_beats = (OutBeatsW + 1)'(out_beats) + 1'b1;

  always_comb begin
    head = '0;
    head.etype = cur.raw ? EVT_RX_RAW : EVT_RX;
    head.beats = (event_beats > (OutBeatsW + 1)'(8'hff)) ? 8'hff : event_beats[7:0];
    head.sid = cur.sid;
    head.flags = cur.flags;
    head.len = 16'(cur.len);
    head.seq = cur.seq;
  end

  // Payload beat from two entries, shifted to the first payload byte
  logic [RxEntryW-1:0] shifted;
  logic [Bytes-1:0] beat_keep;
  logic emit;
  logic emit_last;

  assign shifted = RxEntryW'({rd_data, prev_entry} >> {cur.shift, 3'b000});
  assign emit = read_inflight && have_prev;
  assign emit_last = (beats_left == OutBeatsW'(1));
  assign beat_keep = emit_last ? Bytes'((17'd1 << last_bytes) - 17'd1) : '1;

  always_comb begin
    out_push = 1'b0;
    out_in   = '{data: head, keep: '1, last: 1'b0};
    if (state == ST_HEAD && room) begin
      out_push = 1'b1;
    end else if (emit) begin
      out_push = 1'b1;
      for (int lane = 0; lane < Bytes; lane++) begin
        out_in.data[lane*8+:8] = beat_keep[lane] ? shifted[lane*8+:8] : 8'h00;
      end
      out_in.keep = beat_keep;
      out_in.last = emit_last;
    end
  end

  // Step through the descriptors
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      frame_base <= '0;
      read_inflight <= 1'b0;
      have_prev <= 1'b0;
      reads_left <= '0;
      beats_left <= '0;
      release_valid <= 1'b0;
    end else begin
      read_inflight <= rd_en;
      release_valid <= 1'b0;
      if (read_inflight) begin
        have_prev <= 1'b1;
      end
      unique case (state)
        ST_IDLE: begin
          if (!desc_empty) begin
            if (desc.deliver) begin
              state <= ST_HEAD;
            end else begin
              release_valid <= 1'b1;
              frame_base <= frame_base + RxPtrW'(desc.entries);
            end
          end
        end
        ST_HEAD: begin
          if (room) begin
            state <= ST_DATA;
            reads_left <= (OutBeatsW + 1)'(out_beats) + 1'b1;
            beats_left <= out_beats;
            have_prev <= 1'b0;
          end
        end
        default: begin
          if (rd_en) begin
            reads_left <= reads_left - 1'b1;
          end
          if (emit) begin
            beats_left <= beats_left - 1'b1;
            if (emit_last) begin
              state <= ST_IDLE;
              release_valid <= 1'b1;
              frame_base <= frame_base + RxPtrW'(release_entries);
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (desc_pop) begin
      cur <= desc.event_info;
      release_entries <= desc.entries;
    end
    if (state == ST_HEAD) begin
      read_ptr <= frame_base + RxPtrW'(cur.first_entry);
    end else if (rd_en) begin
      read_ptr <= read_ptr + 1'b1;
    end
    if (read_inflight) begin
      prev_entry <= rd_data;
    end
  end

  // Count promised beats until the event FIFO room shows them
  logic [1:0] taken_delay;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_delay   <= '0;
      pending_beats <= '0;
    end else begin
      taken_delay   <= {taken_delay[0], out_pop};
      pending_beats <= pending_beats + commit_beats - PendW'(taken_delay[1]);
    end
  end

  // The descriptor places are held by the FIFO writer, so the queue never overflows
  logic unused_flags;

  assign unused_flags = desc_full ^ out_full ^ (^desc_count);
endmodule
