// Host segment staging: double buffer, realignment and payload sum

module mz_txb_stage
  import mz_pkg::*;
#(
    parameter int unsigned LenW = 12,
    parameter int unsigned StageBytes = 2048
) (
    input logic clk,
    input logic rst,

    // Segments to stage, in frame order
    input logic req_valid,
    output logic req_ready,
    input logic req_slot,
    input logic req_tls,
    input logic [HbufAddrW-1:0] req_offset,
    input logic [LenW-1:0] req_len,

    // Job slots whose session has stopped
    input logic [1:0] stop,

    mz_hbuf_rd_if.reader hbuf,

    // TLS segments: record words from the sealing unit, which reads the
    // plaintext through this port
    output logic seal_start,
    output logic seal_skip,
    input logic seal_idle,
    input logic seal_pt_req,
    input logic [HbufAddrW-5:0] seal_pt_addr,
    output logic seal_pt_gnt,
    output logic seal_pt_rvalid,
    input logic seal_word_valid,
    input logic [AxiDataW-1:0] seal_word_data,

    // Segment staged and summed
    output logic done_valid,
    output logic done_slot,
    output logic done_skip,
    output logic [15:0] done_sum,

    // Staged payload, byte 0 in lane 0, segments back to back
    output logic pay_valid,
    output logic [MacDataW-1:0] pay_data,
    input logic pay_pop,

    // Drop of the oldest staged segment, unread
    input  logic drop_req,
    input  logic drop_taken,
    output logic drop_gone
);
  localparam int unsigned WordBytes = AxiDataW / 8;
  localparam int unsigned StageWords = StageBytes / WordBytes;
  localparam int unsigned WordIdxW = $clog2(StageWords);
  localparam int unsigned WordCntW = WordIdxW + 2;
  localparam int unsigned OffW = $clog2(WordBytes);
  localparam int unsigned HbufWordW = HbufAddrW - OffW;
  localparam int unsigned ReqW = 2 + HbufAddrW + LenW;
  localparam int unsigned AccW = 16 + WordIdxW + 4;
  localparam int unsigned BufAddrW = WordIdxW + 1;

  // Segment queue
  logic req_empty;
  logic req_full;
  logic req_pop;
  logic skip_pop;
  logic skip_q;
  logic skip_slot_q;
  logic [ReqW-1:0] req_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy outputs of the queues are not needed, so they stay open
  logic [1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mz_fifo #(
      .Width(ReqW),
      .Depth(2)
  ) u_req_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (req_valid && req_ready),
      .wdata({req_slot, req_tls, req_offset, req_len}),
      .pop  (req_pop || skip_pop),
      .rdata(req_head),
      .empty(req_empty),
      .full (req_full),
      .count(req_count)
  );

  assign req_ready = !req_full;

  // Segment in progress
  logic busy;
  logic cur_slot;
  logic cur_tls;
  logic [OffW-1:0] cur_off;
  logic [LenW-1:0] cur_len;
  logic [HbufWordW-1:0] base_word;
  logic [WordCntW-1:0] words_in;
  logic [WordCntW-1:0] words_out;
  logic [WordCntW-1:0] issue_cnt;
  logic [WordCntW-1:0] recv_cnt;
  logic [AxiDataW-1:0] prev_word;
  logic flush_pending;
  logic wbuf;
  logic acc_done;
  logic fold_done;

  logic [OffW-1:0] head_off;
  logic [LenW-1:0] head_len;
  logic [HbufAddrW-1:0] head_offset;
  logic head_slot;
  logic head_tls;

  assign {head_slot, head_tls, head_offset, head_len} = req_head;
  assign head_off = head_offset[OffW-1:0];
  assign req_pop = !busy && !req_empty && (!head_tls || seal_idle) && !stop[head_slot];
  assign seal_start = req_pop && head_tls;

  // Skip a segment of a stopped session unread and unsealed, so that the
  // frame builder can drop it at once
  assign skip_pop = !busy && !req_empty && (!head_tls || seal_idle) && stop[head_slot];
  assign seal_skip = skip_pop && head_tls;

  always_ff @(posedge clk) begin
    if (rst) begin
      skip_q <= 1'b0;
    end else begin
      skip_q <= skip_pop;
    end
  end

  always_ff @(posedge clk) begin
    skip_slot_q <= head_slot;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
      wbuf <= 1'b0;
      cur_tls <= 1'b0;
    end else if (req_pop) begin
      busy <= 1'b1;
      cur_tls <= head_tls;
    end else if (fold_done) begin
      busy <= 1'b0;
      wbuf <= !wbuf;
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      cur_slot  <= head_slot;
      cur_off   <= head_off;
      cur_len   <= head_len;
      base_word <= head_offset[HbufAddrW-1:OffW];
      words_in  <= WordCntW'((LenW'(head_off) + head_len + LenW'(WordBytes - 1)) >> OffW);
      words_out <= WordCntW'((head_len + LenW'(WordBytes - 1)) >> OffW);
    end
  end

  // Read the host buffer, or lend the port to the sealing unit
  logic issue;
  logic in_valid;
  logic [AxiDataW-1:0] in_data;
  logic read_valid;
  logic [AxiDataW-1:0] read_data;

  assign hbuf.req = cur_tls ? seal_pt_req : busy && (issue_cnt != words_in);
  assign hbuf.addr = cur_tls ? seal_pt_addr : base_word + HbufWordW'(issue_cnt);
  assign issue = hbuf.req && hbuf.gnt && !cur_tls;
  assign seal_pt_gnt = hbuf.gnt && cur_tls;
  assign seal_pt_rvalid = hbuf.rvalid && cur_tls;
  assign in_valid = cur_tls ? seal_word_valid : read_valid;
  assign in_data = cur_tls ? seal_word_data : read_data;

  // Register the host buffer data, which comes late in its cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= hbuf.rvalid && !cur_tls;
    end
  end

  always_ff @(posedge clk) begin
    if (hbuf.rvalid) begin
      read_data <= hbuf.rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      issue_cnt <= '0;
      recv_cnt  <= '0;
    end else begin
      if (issue) begin
        issue_cnt <= issue_cnt + 1'b1;
      end
      if (in_valid) begin
        recv_cnt <= recv_cnt + 1'b1;
      end
    end
  end

  // Realign to payload byte 0
  logic emit;
  logic [WordCntW-1:0] emit_idx;
  logic [AxiDataW-1:0] emit_word;
  logic [2*AxiDataW-1:0] pair;
  logic last_in;

  assign last_in = (recv_cnt == words_in - 1'b1);

  always_comb begin
    emit = 1'b0;
    emit_idx = recv_cnt;
    pair = {in_data, prev_word};
    if (in_valid) begin
      if (cur_off == '0) begin
        emit = 1'b1;
        pair = {{AxiDataW{1'b0}}, in_data};
      end else begin
        emit = (recv_cnt != '0);
        emit_idx = recv_cnt - 1'b1;
      end
    end else if (flush_pending) begin
      emit = 1'b1;
      emit_idx = words_in - 1'b1;
      pair = {{AxiDataW{1'b0}}, prev_word};
    end
    emit_word = AxiDataW'(pair >> {cur_off, 3'b000});
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      flush_pending <= 1'b0;
    end else begin
      flush_pending <= in_valid && last_in && (cur_off != '0) && (words_out == words_in);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prev_word <= in_data;
    end
  end

  // Stage 1: aligned word with its byte count
  logic e1_valid;
  logic e1_last;
  logic [WordIdxW-1:0] e1_idx;
  logic [OffW:0] e1_bytes;
  logic [AxiDataW-1:0] e1_word;
  logic emit_last;
  logic [OffW:0] tail_bytes;

  assign emit_last  = (emit_idx == words_out - 1'b1);
  assign tail_bytes = (OffW + 1)'(cur_len - LenW'({emit_idx, {OffW{1'b0}}}));

  always_ff @(posedge clk) begin
    if (rst) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      e1_last  <= emit_last;
      e1_idx   <= WordIdxW'(emit_idx);
      e1_bytes <= emit_last ? tail_bytes : (OffW + 1)'(WordBytes);
      e1_word  <= emit_word;
    end
  end

  // Stage 2: masked pair sums of big-endian halfwords
  logic [7:0] masked[WordBytes];
  logic [16:0] pair_sum[4];
  logic [16:0] pair_sum_q[4];
  logic e2_valid;
  logic e2_last;

  always_comb begin
    for (int b = 0; b < WordBytes; b++) begin
      masked[b] = ((OffW + 1)'(b) < e1_bytes) ? e1_word[8*b+:8] : 8'h00;
    end
    for (int k = 0; k < 4; k++) begin
      pair_sum[k] = 17'({masked[4*k], masked[4*k+1]}) + 17'({masked[4*k+2], masked[4*k+3]});
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      e2_valid <= 1'b0;
    end else begin
      e2_valid <= e1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (e1_valid) begin
      e2_last <= e1_last;
      for (int k = 0; k < 4; k++) begin
        pair_sum_q[k] <= pair_sum[k];
      end
    end
  end

  // Stage 3: word sum, stage 4: accumulate
  logic [18:0] word_sum_q;
  logic e3_valid;
  logic e3_last;
  logic [AccW-1:0] acc;

  always_ff @(posedge clk) begin
    if (rst) begin
      e3_valid  <= 1'b0;
      acc_done  <= 1'b0;
      fold_done <= 1'b0;
    end else begin
      e3_valid  <= e2_valid;
      acc_done  <= e3_valid && e3_last;
      fold_done <= acc_done;
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid) begin
      e3_last <= e2_last;
      word_sum_q <= 19'(pair_sum_q[0]) + 19'(pair_sum_q[1]) + 19'(pair_sum_q[2]) +
          19'(pair_sum_q[3]);
    end
    if (req_pop) begin
      acc <= '0;
    end else if (e3_valid) begin
      acc <= acc + AccW'(word_sum_q);
    end
  end

  // Fold the accumulated sum
  logic [16:0] fold_plain;
  logic [15:0] fold_plus_one;

  assign fold_plain = {1'b0, acc[15:0]} + 17'(acc[AccW-1:16]);
  assign fold_plus_one = acc[15:0] + 16'(acc[AccW-1:16]) + 16'd1;

  always_ff @(posedge clk) begin
    if (acc_done) begin
      done_sum <= fold_plain[16] ? fold_plus_one[15:0] : fold_plain[15:0];
    end
  end

  assign done_valid = fold_done || skip_q;
  assign done_slot  = skip_q ? skip_slot_q : cur_slot;
  assign done_skip  = skip_q;

  // Double buffer
  logic re;
  logic [BufAddrW-1:0] raddr;
  logic [AxiDataW-1:0] rdata;

  mz_ram_1r1w #(
      .Depth(2 * StageWords),
      .Width(AxiDataW)
  ) u_buf (
      .clk(clk),
      .we(e1_valid),
      .waddr({wbuf, e1_idx}),
      .wdata(e1_word),
      .re(re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // Readout queue of staged lengths
  logic rq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic rq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rq_pop;
  logic [LenW-1:0] rq_len;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mz_fifo #(
      .Width(LenW),
      .Depth(2)
  ) u_rq_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (fold_done),
      .wdata(cur_len),
      .pop  (rq_pop),
      .rdata(rq_len),
      .empty(rq_empty),
      .full (rq_full),
      .count(rq_count)
  );

  // Read the buffer ahead of the beat formatter
  logic ro_active;
  logic ro_cancel;
  logic [1:0] seg_tag;
  logic [1:0] re_tag_q;
  logic [1:0] head_tag;
  logic dropping;
  logic drop_pop;
  logic [1:0] drop_tag_q;
  logic [1:0] oldest_tag;
  logic [1:0] drop_distance;
  logic drop_read_done;
  logic rbuf;
  logic [WordCntW-1:0] ro_words;
  logic ro_odd;
  logic [WordCntW-1:0] ro_issue;
  logic re_q;
  logic single_q;
  logic ro_last_word;
  logic wf_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic wf_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wf_pop;
  logic [1:0] wf_count;
  logic [AxiDataW+2:0] wf_head;
  logic half;

  assign rq_pop = !ro_active && !rq_empty;
  assign ro_last_word = (ro_issue == ro_words - 1'b1);
  assign re = ro_active && ((2'(wf_count) + 2'(re_q)) < 2'd2) && !ro_cancel;
  assign raddr = {rbuf, WordIdxW'(ro_issue)};

  // A segment of a stopped session is dropped from the staged queue without
  // being read out. Each readout takes the next of four tags, so that the
  // words of the dropped segment are told apart from those of the segments
  // read out behind it.
  assign head_tag = wf_head[AxiDataW+2:AxiDataW+1];
  assign oldest_tag = !wf_empty ? head_tag : re_q ? re_tag_q : ro_active ? seg_tag : seg_tag + 1'b1;
  assign drop_distance = seg_tag - drop_tag_q;
  assign ro_cancel = dropping && (drop_distance == 2'd0);
  assign drop_pop = dropping && !wf_empty && (head_tag == drop_tag_q);
  assign drop_read_done = ((drop_distance == 2'd0) && !ro_active) || (drop_distance == 2'd1) ||
      (drop_distance == 2'd2);
  assign drop_gone = dropping && drop_read_done && !(re_q && (re_tag_q == drop_tag_q)) &&
      !(!wf_empty && (head_tag == drop_tag_q));

  always_ff @(posedge clk) begin
    if (rst) begin
      dropping <= 1'b0;
    end else if (drop_taken) begin
      dropping <= 1'b0;
    end else if (drop_req) begin
      dropping <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!dropping) begin
      drop_tag_q <= oldest_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ro_active <= 1'b0;
      rbuf <= 1'b0;
      re_q <= 1'b0;
      seg_tag <= '0;
    end else begin
      re_q <= re;
      if (rq_pop) begin
        seg_tag <= seg_tag + 1'b1;
        // A dropped segment whose readout has not begun ends at once
        if (dropping && (seg_tag + 1'b1 == drop_tag_q)) begin
          rbuf <= !rbuf;
        end else begin
          ro_active <= 1'b1;
        end
      end else if (ro_cancel && ro_active) begin
        ro_active <= 1'b0;
        rbuf <= !rbuf;
      end else if (re && ro_last_word) begin
        ro_active <= 1'b0;
        rbuf <= !rbuf;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      re_tag_q <= seg_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_pop) begin
      ro_words <= WordCntW'((rq_len + LenW'(WordBytes - 1)) >> OffW);
      ro_odd   <= (rq_len[OffW-1:0] != '0) && (rq_len[OffW-1:0] <= OffW'(WordBytes / 2));
      ro_issue <= '0;
    end else if (re) begin
      ro_issue <= ro_issue + 1'b1;
    end
    if (re) begin
      single_q <= ro_last_word && ro_odd;
    end
  end

  mz_fifo #(
      .Width(AxiDataW + 3),
      .Depth(2)
  ) u_word_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (re_q),
      .wdata({re_tag_q, single_q, rdata}),
      .pop  (wf_pop),
      .rdata(wf_head),
      .empty(wf_empty),
      .full (wf_full),
      .count(wf_count)
  );

  // Split words into beats
  assign pay_valid = !wf_empty && !drop_pop;
  assign pay_data = half ? wf_head[AxiDataW-1:MacDataW] : wf_head[MacDataW-1:0];
  assign wf_pop = (pay_pop && (half || wf_head[AxiDataW])) || drop_pop;

  always_ff @(posedge clk) begin
    if (rst) begin
      half <= 1'b0;
    end else if (pay_pop) begin
      half <= !wf_pop;
    end
  end
endmodule
