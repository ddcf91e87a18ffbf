// Event merger and event FIFO

module mz_host_evt
  import mz_pkg::*;
#(
    parameter  int unsigned Depth   = 512,
    parameter  int unsigned Reserve = 2 * (MaxHitsPerTick + 8),
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst,
    input logic accept_en,

    // Completions, at most one source valid at a time
    mz_done_if.dst done_trig,
    mz_done_if.dst done_tmpl,
    mz_done_if.dst done_sess,
    input logic local_valid,
    output logic local_ready,
    input tag_t local_tag,
    input opcode_e local_opcode,
    input status_e local_status,

    mz_evt_if.dst   evt_sess,
    mz_rxevt_if.dst rxevt,
    mz_axis_if.src  evt_out,

    output logic [2:0] done_taken,
    output logic cmd_error,
    output logic event_sent,
    output logic pending
);
  localparam int unsigned KeepW = EvtDataW / 8;
  localparam int unsigned EntryW = EvtDataW + KeepW + 1;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef enum logic [1:0] {
    SRC_DONE = 2'd0,
    SRC_SESS = 2'd1,
    SRC_RX   = 2'd2,
    SRC_NONE = 2'd3
  } source_e;

  typedef struct packed {
    logic last;
    logic [KeepW-1:0] keep;
    logic [EvtDataW-1:0] data;
  } entry_t;

  // Space accounting over every beat taken and not yet sent
  logic [CountW-1:0] free_beats;
  logic [CountW-1:0] bulk_free;
  logic [CountW:0] bulk_level;
  logic fifo_write;
  logic out_pop;

  // Count the free beats and the free beats less the reserve in registers of
  // their own, because the arbiter compares both in the cycle that moves
  // them. A step by one forms its carries from the count alone, so that the
  // late up and down decisions pass only two gates to the register.
  function automatic logic [CountW:0] step(input logic [CountW:0] value, input logic up,
                                           input logic down);
    logic [CountW:0] ones_below;
    logic [CountW:0] zeros_below;
    ones_below[0]  = 1'b1;
    zeros_below[0] = 1'b1;
    for (int i = 1; i <= CountW; i++) begin
      ones_below[i]  = ones_below[i-1] && value[i-1];
      zeros_below[i] = zeros_below[i-1] && !value[i-1];
    end
    return value ^ ((ones_below & {(CountW + 1) {up}}) | (zeros_below & {(CountW + 1) {down}}));
  endfunction

  logic count_up;
  logic count_down;
  /* verilator lint_off UNUSEDSIGNAL */
  // The step is one bit wider than the free count, which never reaches it
  logic [CountW:0] free_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign count_up   = out_pop && !fifo_write;
  assign count_down = fifo_write && !out_pop;
  assign free_next  = step({1'b0, free_beats}, count_up, count_down);

  always_ff @(posedge clk) begin
    if (rst) begin
      free_beats <= CountW'(Depth);
      bulk_level <= (CountW + 1)'(Depth - Reserve);
    end else begin
      free_beats <= free_next[CountW-1:0];
      bulk_level <= step(bulk_level, count_up, count_down);
    end
  end

  assign bulk_free = bulk_level[CountW] ? '0 : bulk_level[CountW-1:0];
  assign pending   = (free_beats != CountW'(Depth));

  // Select the completion source
  logic done_valid;
  evt_done_t done_beat;
  logic done_grant;

  always_comb begin
    done_beat = '0;
    done_beat.etype = EVT_DONE;
    done_beat.beats = 8'd1;
    done_valid = 1'b1;
    if (done_trig.valid) begin
      done_beat.tag = done_trig.tag;
      done_beat.opcode = done_trig.opcode;
      done_beat.status = done_trig.status;
      done_beat.detail = done_trig.detail;
    end else if (done_tmpl.valid) begin
      done_beat.tag = done_tmpl.tag;
      done_beat.opcode = done_tmpl.opcode;
      done_beat.status = done_tmpl.status;
      done_beat.detail = done_tmpl.detail;
    end else if (done_sess.valid) begin
      done_beat.tag = done_sess.tag;
      done_beat.opcode = done_sess.opcode;
      done_beat.status = done_sess.status;
      done_beat.detail = done_sess.detail;
    end else if (local_valid) begin
      done_beat.tag = local_tag;
      done_beat.opcode = local_opcode;
      done_beat.status = local_status;
    end else begin
      done_valid = 1'b0;
    end
  end

  assign done_trig.ready = done_grant && done_trig.valid;
  assign done_tmpl.ready = done_grant && !done_trig.valid && done_tmpl.valid;
  assign done_sess.ready = done_grant && !done_trig.valid && !done_tmpl.valid && done_sess.valid;
  assign local_ready = done_grant && !done_trig.valid && !done_tmpl.valid && !done_sess.valid;
  assign done_taken = {done_sess.ready, done_tmpl.ready, done_trig.ready};
  assign cmd_error = done_grant && (done_beat.status != ST_OK);

  // Arbitrate per event, round robin, and keep a multi-beat event whole. An
  // event is picked while the merger is idle and its beats follow from the
  // next cycle, so the beat steering depends on a register only.
  logic [7:0] rx_beats_needed;
  logic done_fits;
  logic sess_fits;
  logic rx_fits;
  source_e owner;
  source_e last_owner;
  logic sess_second;
  source_e pick;

  assign rx_beats_needed = (rxevt.tdata[15:8] == 8'd0) ? 8'd1 : rxevt.tdata[15:8];
  assign done_fits = accept_en && done_valid && (bulk_free != '0);
  assign sess_fits = accept_en && evt_sess.valid
      && ((evt_sess.fire ? free_beats : bulk_free) >= (evt_sess.two_beats ? CountW'(2) : CountW'(1)));
  assign rx_fits = accept_en && rxevt.tvalid && (bulk_free >= CountW'(rx_beats_needed));

  always_comb begin
    pick = SRC_NONE;
    unique case (last_owner)
      SRC_DONE: begin
        if (sess_fits) pick = SRC_SESS;
        else if (rx_fits) pick = SRC_RX;
        else if (done_fits) pick = SRC_DONE;
      end
      SRC_SESS: begin
        if (rx_fits) pick = SRC_RX;
        else if (done_fits) pick = SRC_DONE;
        else if (sess_fits) pick = SRC_SESS;
      end
      default: begin
        if (done_fits) pick = SRC_DONE;
        else if (sess_fits) pick = SRC_SESS;
        else if (rx_fits) pick = SRC_RX;
      end
    endcase
  end

  // Steer one beat into the FIFO
  entry_t write_entry;
  logic   rx_beat;
  logic   sess_beat;

  assign done_grant = (owner == SRC_DONE);
  assign sess_beat = (owner == SRC_SESS);
  assign rx_beat = (owner == SRC_RX) && rxevt.tvalid && (bulk_free != '0);

  assign evt_sess.ready = sess_beat && (!evt_sess.two_beats || sess_second);
  assign rxevt.tready = rx_beat;

  always_comb begin
    write_entry = '0;
    unique case (owner)
      SRC_DONE: begin
        write_entry.data = done_beat;
        write_entry.keep = '1;
        write_entry.last = 1'b1;
      end
      SRC_SESS: begin
        write_entry.data = evt_sess.beats[sess_second];
        write_entry.keep = '1;
        write_entry.last = !evt_sess.two_beats || sess_second;
      end
      SRC_RX: begin
        write_entry.data = rxevt.tdata;
        write_entry.keep = rxevt.tkeep;
        write_entry.last = rxevt.tlast;
      end
      default: ;
    endcase
  end

  assign fifo_write = done_grant || sess_beat || rx_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      owner <= SRC_NONE;
      last_owner <= SRC_NONE;
      sess_second <= 1'b0;
    end else begin
      unique case (owner)
        SRC_NONE: begin
          owner <= pick;
          if (pick != SRC_NONE) begin
            last_owner <= pick;
          end
        end
        SRC_SESS: begin
          if (evt_sess.ready) begin
            owner <= SRC_NONE;
            sess_second <= 1'b0;
          end else begin
            sess_second <= 1'b1;
          end
        end
        SRC_RX: begin
          if (rx_beat && rxevt.tlast) begin
            owner <= SRC_NONE;
          end
        end
        default: owner <= SRC_NONE;
      endcase
    end
  end

  // Register each beat before the RAM write, off the arbitration path
  logic   ram_write;
  entry_t ram_wdata;

  always_ff @(posedge clk) begin
    if (rst) begin
      ram_write <= 1'b0;
    end else begin
      ram_write <= fifo_write;
    end
  end

  // Load the data every cycle, because an enable would put the late write
  // decision on all of its bits
  always_ff @(posedge clk) begin
    ram_wdata <= write_entry;
  end

  // Event FIFO storage
  logic [AddrW-1:0] write_ptr;
  logic [AddrW-1:0] read_ptr;
  logic [CountW-1:0] ram_count;
  logic ram_read;
  logic read_inflight;
  entry_t ram_rdata;
  logic out_push;
  entry_t out_head;
  logic out_empty;
  logic out_full;
  logic [OutCountW-1:0] out_count;

  mz_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_ram (
      .clk(clk),
      .we(ram_write),
      .waddr(write_ptr),
      .wdata(ram_wdata),
      .re(ram_read),
      .raddr(read_ptr),
      .rdata(ram_rdata)
  );

  // Prefetch into the output buffer while it has room for every read in flight
  assign ram_read = (ram_count != '0)
      && ((CountW'(out_count) + CountW'(read_inflight)) < CountW'(OutDepth));
  assign out_push = read_inflight;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      read_inflight <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      ram_count <= ram_count + CountW'(ram_write) - CountW'(ram_read);
      read_inflight <= ram_read;
    end
  end

  mz_fifo #(
      .Width(EntryW),
      .Depth(OutDepth)
  ) u_out (
      .clk  (clk),
      .rst  (rst),
      .push (out_push),
      .wdata(ram_rdata),
      .pop  (out_pop),
      .rdata(out_head),
      .empty(out_empty),
      .full (out_full),
      .count(out_count)
  );

  // Stream the events out
  assign evt_out.tvalid = !out_empty;
  assign evt_out.tdata = out_head.data;
  assign evt_out.tkeep = out_head.keep;
  assign evt_out.tlast = out_head.last;
  assign evt_out.tuser = '0;
  assign out_pop = evt_out.tvalid && evt_out.tready;
  assign event_sent = out_pop && out_head.last;

  // The prefetch credit bounds the output buffer instead
  logic unused_flags;

  assign unused_flags = out_full;

  // Report the room outside the fire reserve. The receive path registers it.
  assign rxevt.room_beats = accept_en ? 12'(bulk_free) : '0;
endmodule
