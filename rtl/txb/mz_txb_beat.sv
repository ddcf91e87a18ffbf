// Beat formatter: header beats, payload realignment, abort beat

module mz_txb_beat
  import mz_pkg::*;
#(
    parameter int unsigned HdrBytes = 72,
    parameter int unsigned LenW = 12
) (
    input logic clk,
    input logic rst,

    // Frame at the head of the slot queue
    input logic startable,
    input job_id_t frame_id,
    input logic [HdrBytes*8-1:0] hdr_bytes,
    input logic [6:0] hdr_len,
    input logic [LenW-1:0] pay_len,
    input logic has_tcp,
    input logic fire,
    input logic spec_wait,
    input logic resend,
    input logic copy_en,
    input logic ip_ready,
    input logic tcp_ready,
    input logic verdict_valid,
    input logic verdict_ok,
    input logic kill,
    input logic hold_abort,
    input logic copy_block,

    // Payload, byte 0 in lane 0
    input logic pay_valid,
    input logic [MacDataW-1:0] pay_data,
    output logic pay_pop,
    output logic pay_pop_ahead,
    output logic [MacDataW/8-1:0] pay_keep,
    output logic [3:0] pay_bytes,
    output logic pay_first,
    output logic pay_last,

    // Generated beat
    output logic active,
    output logic gen,
    output logic gen_first,
    output logic gen_end,
    output logic gen_abort,
    output logic gen_pass,
    output logic gen_late_verdict,
    output logic gen_late_info,

    // Beat accepted by the MAC
    output logic out_first,
    output logic out_pass,
    output job_id_t out_id,

    mz_axis_if.src mac_tx
);
  localparam int unsigned Lanes = MacDataW / 8;
  localparam int unsigned CsumBeat = 6;
  localparam int unsigned IpCsumBeat = 3;
  localparam int unsigned HdrBeats = HdrBytes / Lanes;
  localparam int unsigned BeatIdxW = LenW - 3;
  localparam int unsigned SideW = 1 + 1 + JobIdW;
  localparam int unsigned SkidW = MacDataW + Lanes + 1 + 1 + SideW;

  // Frame progress
  logic [BeatIdxW-1:0] beat_idx;
  logic [LenW-1:0] bytes_left;
  logic [LenW-1:0] pay_left;
  logic [47:0] residual;

  logic [BeatIdxW-1:0] idx;
  logic [LenW-1:0] left;
  logic [LenW-1:0] pleft;
  logic [BeatIdxW-1:0] mixed_beat;
  logic [2:0] shift;
  logic need_pay;

  assign idx = active ? beat_idx : '0;
  assign left = active ? bytes_left : LenW'(hdr_len) + pay_len;
  assign pleft = active ? pay_left : pay_len;
  assign mixed_beat = BeatIdxW'(hdr_len[6:3]);
  assign shift = hdr_len[2:0];
  assign need_pay = (idx >= mixed_beat) && (pleft != '0);

  // Header beat
  logic [MacDataW-1:0] hdr_beat;

  always_comb begin
    hdr_beat = '0;
    for (int b = 0; b < HdrBeats; b++) begin
      if (idx == BeatIdxW'(b)) begin
        hdr_beat = hdr_bytes[b*MacDataW+:MacDataW];
      end
    end
  end

  // Realign the payload behind the header or the residual bytes
  logic [47:0] low_src;
  logic [MacDataW-1:0] merged;
  logic [MacDataW-1:0] low_part;
  logic [47:0] next_residual;
  logic [Lanes-1:0] low_keep;

  assign low_src = (idx == mixed_beat) ? hdr_beat[47:0] : residual;

  always_comb begin
    unique case (shift)
      3'd2: begin
        merged = {pay_data[MacDataW-17:0], low_src[15:0]};
        low_part = {48'h0, low_src[15:0]};
        next_residual = {32'h0, pay_data[MacDataW-1-:16]};
        low_keep = 8'h03;
      end
      3'd6: begin
        merged = {pay_data[15:0], low_src[47:0]};
        low_part = {16'h0, low_src[47:0]};
        next_residual = pay_data[MacDataW-1-:48];
        low_keep = 8'h3f;
      end
      default: begin
        merged = pay_data;
        low_part = '0;
        next_residual = '0;
        low_keep = '0;
      end
    endcase
  end

  // Abort and stall decisions
  logic verdict_no;
  logic abort_verdict;
  logic abort_late_verdict;
  logic abort_kill;
  logic abort_info;
  logic abort_no_data;
  logic abort;
  logic stall;
  logic at_csum;
  logic in_ready;

  assign at_csum = (idx == BeatIdxW'(CsumBeat));
  assign verdict_no = spec_wait && verdict_valid && !verdict_ok;
  assign abort_verdict = fire && verdict_no &&
      ((idx == BeatIdxW'(CsumBeat)) || ((idx < BeatIdxW'(CsumBeat)) && !hold_abort));
  assign abort_late_verdict = fire && spec_wait && at_csum && !verdict_valid;
  assign abort_kill = fire && kill &&
      (at_csum || ((idx < BeatIdxW'(CsumBeat)) && !hold_abort && (!spec_wait || verdict_valid)));
  assign abort_info = fire && at_csum && (!tcp_ready || (need_pay && !pay_valid));
  assign abort_no_data = resend && need_pay && !pay_valid;
  assign abort = abort_verdict || abort_late_verdict || abort_kill || abort_info || abort_no_data;

  assign stall = (need_pay && !pay_valid) || (need_pay && copy_en && copy_block) ||
      (has_tcp && (idx == BeatIdxW'(IpCsumBeat)) && !ip_ready) ||
      (has_tcp && at_csum && !tcp_ready);

  // Send a fire beat up to the checksum beat straight to the MAC register, never
  // into the skid entry, so that its checks are those of the cycle before it is offered
  logic early_beat;
  logic port_free;
  logic gen_ahead;

  assign early_beat = fire && (idx <= BeatIdxW'(CsumBeat));
  assign port_free = !early_beat || !mac_tx.tvalid || mac_tx.tready;

  assign gen_ahead = in_ready && (active || startable) && (abort || !stall);
  assign gen = gen_ahead && port_free;
  assign gen_first = gen && !active;
  assign pay_pop = gen && need_pay && !abort;

  // Payload pop as if the MAC took the held beat, which keeps the ready of the
  // MAC off the ring room sums. A frame's first beat never carries payload, so
  // the pop is written for an active frame, which also keeps the start off
  // those sums.
  assign pay_pop_ahead = active && in_ready && !stall && need_pay && !abort;

  // Beat contents
  logic [MacDataW-1:0] beat_data;
  logic [Lanes-1:0] beat_keep;
  logic beat_last;

  always_comb begin
    if (idx < mixed_beat) begin
      beat_data = hdr_beat;
    end else if (abort) begin
      beat_data = low_part;
    end else begin
      beat_data = merged;
    end
    if (abort) begin
      beat_keep = (idx < mixed_beat) ? '1 : low_keep;
    end else if (left >= LenW'(Lanes)) begin
      beat_keep = '1;
    end else begin
      beat_keep = Lanes'({Lanes{1'b1}} >> (LenW'(Lanes) - left));
    end
  end

  assign beat_last = abort || (left <= LenW'(Lanes));
  assign gen_end = gen && beat_last;
  assign gen_abort = gen && abort;
  assign gen_late_verdict = gen && abort_late_verdict;
  assign gen_late_info = gen && abort_info;

  // Payload beat bookkeeping for the ring copy
  assign pay_keep = (pleft >= LenW'(Lanes)) ? '1 : Lanes'({Lanes{1'b1}} >> (LenW'(Lanes) - pleft));

  // Bytes of the payload beat, from both candidates of the bytes left, so
  // that the ring room sums start from registers
  logic [3:0] bytes_active;
  logic [3:0] bytes_first;

  assign bytes_active = (pay_left >= LenW'(Lanes)) ? 4'(Lanes) : 4'(pay_left);
  assign bytes_first = (pay_len >= LenW'(Lanes)) ? 4'(Lanes) : 4'(pay_len);
  assign pay_bytes = active ? bytes_active : bytes_first;
  assign pay_first = (pleft == pay_len);
  assign pay_last = (pleft <= LenW'(Lanes));

  // Advance the frame
  always_ff @(posedge clk) begin
    if (rst) begin
      active <= 1'b0;
    end else if (gen) begin
      active <= !beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (gen) begin
      beat_idx   <= idx + 1'b1;
      bytes_left <= left - LenW'(Lanes);
      if (pay_pop) begin
        pay_left <= pay_last ? '0 : pleft - LenW'(Lanes);
        residual <= next_residual;
      end else begin
        pay_left <= pleft;
      end
    end
  end

  // Output register with a skid entry
  logic [SkidW-1:0] skid_in;
  logic [SkidW-1:0] skid_out;
  logic skid_valid;
  logic skid_pass;

  assign skid_pass = has_tcp && !resend && at_csum && !abort;
  assign gen_pass  = gen && skid_pass;
  assign skid_in   = {beat_data, beat_keep, beat_last, abort, gen_first, skid_pass, frame_id};

  mz_skid #(
      .Width(SkidW)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .in_valid(gen),
      .in_ready(in_ready),
      .in_data(skid_in),
      .out_valid(skid_valid),
      .out_ready(mac_tx.tready),
      .out_data(skid_out)
  );

  assign mac_tx.tvalid = skid_valid;
  assign {mac_tx.tdata, mac_tx.tkeep, mac_tx.tlast, mac_tx.tuser, out_first, out_pass, out_id} =
      skid_out;
endmodule
