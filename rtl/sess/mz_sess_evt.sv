// Session events and completions

module mz_sess_evt
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input logic clk,
    input logic rst,

    // Frame reports and send completions, room kept by the flight table
    input logic report_push,
    input report_t report,
    output logic [$clog2(FlightDepth+1)-1:0] report_free,
    input logic fdone_push,
    input done_t fdone,
    output logic [$clog2(FlightDepth+1)-1:0] fdone_free,

    // Refusals, two a cycle
    input logic ref0_push,
    input refusal_t ref0,
    input logic ref1_push,
    input refusal_t ref1,
    output logic ref_room,

    input logic hb_evt_valid,
    input logic [1:0][EvtDataW-1:0] hb_evt_beats,
    output logic hb_evt_ready,

    input  logic  cmd_done_valid,
    input  done_t cmd_done,
    output logic  cmd_done_ready,
    input  logic  hb_done_valid,
    input  done_t hb_done,
    output logic  hb_done_ready,
    input  logic  flush_done_valid,
    input  done_t flush_done,
    output logic  flush_done_ready,

    mz_evt_if.src evt,
    mz_done_if.src done,
    mz_fire_rpt_if.src fire_rpt,
    output logic stat_fired,
    output logic stat_refused
);
  localparam int unsigned CountW = $clog2(FlightDepth + 1);
  localparam int unsigned RefDepth = 16;
  localparam int unsigned RefPtrW = $clog2(RefDepth);

  logic rep_pop;
  logic rep_empty;
  logic rep_full;
  logic [CountW-1:0] rep_count;
  logic [$bits(report_t)-1:0] rep_word;
  report_t rep_head;

  logic fd_pop;
  logic fd_empty;
  logic fd_full;
  logic [CountW-1:0] fd_count;
  logic [$bits(done_t)-1:0] fd_word;

  refusal_t ref_mem[RefDepth];
  logic [RefPtrW:0] ref_wr;
  logic [RefPtrW:0] ref_rd;
  logic [RefPtrW:0] ref_count;
  logic ref_pop;
  refusal_t ref_head;

  logic evt_load;
  logic evt_from_rep;
  logic evt_from_ref;
  logic evt_from_hb;
  trg_t evt_trg;
  tmpl_t evt_tmpl;
  logic evt_fired;

  logic done_load;

  evt_fired_b0_t fired_b0;
  evt_fired_b1_t fired_b1;
  evt_refused_t refused;

  mz_fifo #(
      .Width($bits(report_t)),
      .Depth(FlightDepth)
  ) u_reports (
      .clk  (clk),
      .rst  (rst),
      .push (report_push),
      .wdata(report),
      .pop  (rep_pop),
      .rdata(rep_word),
      .empty(rep_empty),
      .full (rep_full),
      .count(rep_count)
  );

  mz_fifo #(
      .Width($bits(done_t)),
      .Depth(FlightDepth)
  ) u_dones (
      .clk  (clk),
      .rst  (rst),
      .push (fdone_push),
      .wdata(fdone),
      .pop  (fd_pop),
      .rdata(fd_word),
      .empty(fd_empty),
      .full (fd_full),
      .count(fd_count)
  );

  // Room left, counting the push already on its way
  assign report_free = CountW'(FlightDepth) - rep_count - CountW'(report_push);
  assign fdone_free = CountW'(FlightDepth) - fd_count - CountW'(fdone_push);
  assign rep_head = report_t'(rep_word);

  // Refusal queue with two write ports. Keep a third entry free for the hit that the
  // fire admission has taken but classifies only in the next cycle.
  assign ref_count = ref_wr - ref_rd;
  assign ref_room = (ref_count <= (RefPtrW + 1)'(RefDepth - 3));
  assign ref_head = ref_mem[ref_rd[RefPtrW-1:0]];

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_wr <= '0;
      ref_rd <= '0;
    end else begin
      ref_wr <= ref_wr + (RefPtrW + 1)'(ref0_push) + (RefPtrW + 1)'(ref1_push);
      if (ref_pop) begin
        ref_rd <= ref_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ref0_push) begin
      ref_mem[ref_wr[RefPtrW-1:0]] <= ref0;
    end
    if (ref1_push) begin
      ref_mem[ref_wr[RefPtrW-1:0]+RefPtrW'(ref0_push)] <= ref1;
    end
  end

  // Format FIRED and REFUSED beats
  always_comb begin
    fired_b0 = '0;
    fired_b0.etype = EVT_FIRED;
    fired_b0.beats = 8'd2;
    fired_b0.sid = rep_head.refusal.sid;
    fired_b0.trg = rep_head.refusal.trg;
    fired_b0.tmpl = rep_head.refusal.tmpl;
    fired_b0.rec = rep_head.rec_seq;
    fired_b1.len = rep_head.pay_len;
    fired_b1.seq = rep_head.seq;
    fired_b1.time_first_beat = rep_head.time_first_beat;

    refused = '0;
    refused.etype = EVT_REFUSED;
    refused.beats = 8'd1;
    if (rep_empty) begin
      refused.sid = ref_head.sid;
      refused.trg = ref_head.trg;
      refused.tmpl = ref_head.tmpl;
      refused.reason = ref_head.reason;
    end else begin
      refused.sid = rep_head.refusal.sid;
      refused.trg = rep_head.refusal.trg;
      refused.tmpl = rep_head.refusal.tmpl;
      refused.reason = rep_head.refusal.reason;
    end
  end

  // Merge onto the event channel
  assign evt_load = !evt.valid || evt.ready;
  assign evt_from_rep = evt_load && !rep_empty;
  assign evt_from_ref = evt_load && rep_empty && (ref_count != '0);
  assign evt_from_hb = evt_load && rep_empty && (ref_count == '0) && hb_evt_valid;
  assign rep_pop = evt_from_rep;
  assign ref_pop = evt_from_ref;
  assign hb_evt_ready = evt_from_hb;

  always_ff @(posedge clk) begin
    if (rst) begin
      evt.valid <= 1'b0;
    end else if (evt_load) begin
      evt.valid <= evt_from_rep || evt_from_ref || evt_from_hb;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_load) begin
      if (evt_from_rep && rep_head.fired) begin
        evt.beats <= {fired_b1, fired_b0};
        evt.two_beats <= 1'b1;
      end else if (evt_from_rep || evt_from_ref) begin
        evt.beats <= {EvtDataW'(0), refused};
        evt.two_beats <= 1'b0;
      end else begin
        evt.beats <= hb_evt_beats;
        evt.two_beats <= 1'b1;
      end
      evt.fire  <= evt_from_rep || evt_from_ref;
      evt_fired <= evt_from_rep && rep_head.fired;
      evt_trg   <= evt_from_rep ? rep_head.refusal.trg : ref_head.trg;
      evt_tmpl  <= evt_from_rep ? rep_head.refusal.tmpl : ref_head.tmpl;
    end
  end

  // Report each reserved fire once its event is taken
  always_ff @(posedge clk) begin
    if (rst) begin
      fire_rpt.valid <= 1'b0;
      stat_fired <= 1'b0;
      stat_refused <= 1'b0;
    end else begin
      fire_rpt.valid <= evt.valid && evt.ready && evt.fire;
      stat_fired <= evt.valid && evt.ready && evt.fire && evt_fired;
      stat_refused <= evt.valid && evt.ready && evt.fire && !evt_fired;
    end
    fire_rpt.trg  <= evt_trg;
    fire_rpt.tmpl <= evt_tmpl;
  end

  // Merge completions
  assign done_load = !done.valid || done.ready;
  assign fd_pop = done_load && !fd_empty;
  assign flush_done_ready = done_load && fd_empty;
  assign hb_done_ready = done_load && fd_empty && !flush_done_valid;
  assign cmd_done_ready = done_load && fd_empty && !flush_done_valid && !hb_done_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      done.valid <= 1'b0;
    end else if (done_load) begin
      done.valid <= !fd_empty || flush_done_valid || hb_done_valid || cmd_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      done_t chosen;
      if (!fd_empty) begin
        chosen = done_t'(fd_word);
      end else if (flush_done_valid) begin
        chosen = flush_done;
      end else if (hb_done_valid) begin
        chosen = hb_done;
      end else begin
        chosen = cmd_done;
      end
      done.tag <= chosen.tag;
      done.opcode <= chosen.opcode;
      done.status <= chosen.status;
      done.detail <= chosen.detail;
    end
  end
endmodule
