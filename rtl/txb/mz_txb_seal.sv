// TLS host segment sealing

module mz_txb_seal
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    parameter int unsigned LenW = 12
) (
    input logic clk,
    input logic rst,

    // Segments taken with their jobs, in staging order
    input logic req_valid,
    output logic req_ready,
    input sid_t req_sid,
    input rec_t req_rec,
    input logic [HbufAddrW-1:0] req_offset,
    input logic [RecBytesW-1:0] req_rec_off,
    input logic [RecBytesW-1:0] req_rec_len,
    input logic [LenW-1:0] req_len,

    // Head segment started or skipped by the staging buffer
    input  logic start,
    input  logic skip,
    output logic idle,

    // Plaintext reads of the host buffer
    output logic pt_req,
    output logic [HbufAddrW-5:0] pt_addr,
    input logic pt_gnt,
    input logic pt_rvalid,
    input logic [AxiDataW-1:0] pt_rdata,

    mz_ks_job_if.src ks_job,
    mz_hs_tag_if.src hs_tag,

    // Record words of the segment, byte 0 in bits [7:0]
    output logic word_valid,
    output logic [127:0] word_data
);
  typedef enum logic [1:0] {
    SEAL_IDLE,
    SEAL_SPAN,
    SEAL_BLOCKS,
    SEAL_RUN
  } seal_state_e;

  // Positions count from 11 bytes before the record, so that the 5 header
  // bytes fill the top of word 0 and ciphertext block k is word k + 1
  localparam int unsigned PosW = 16;
  localparam int unsigned WordW = PosW - 4;
  localparam int unsigned HdrBytes = 5;
  localparam int unsigned Lead = 16 - HdrBytes;
  localparam int unsigned ReqW = SidW + RecW + HbufAddrW + 2 * RecBytesW + LenW;
  localparam int unsigned PtDepth = 4;
  localparam int unsigned PtCountW = $clog2(PtDepth + 1);
  localparam int unsigned HbufWordW = HbufAddrW - 4;
  localparam int unsigned HsW = SidW + 2 + 256;
  localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;

  seal_state_e state;

  // Segment queue
  logic req_full;
  logic [ReqW-1:0] req_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The count stays open, and the empty flag is read by the bound checker only
  logic req_empty;
  logic [1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mz_fifo #(
      .Width(ReqW),
      .Depth(2)
  ) u_req_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (req_valid && req_ready),
      .wdata({req_sid, req_rec, req_offset, req_rec_off, req_rec_len, req_len}),
      .pop  (start || skip),
      .rdata(req_head),
      .empty(req_empty),
      .full (req_full),
      .count(req_count)
  );

  assign req_ready = !req_full;
  assign idle = (state == SEAL_IDLE);

  sid_t head_sid;
  rec_t head_rec;
  logic [HbufAddrW-1:0] head_offset;
  logic [RecBytesW-1:0] head_rec_off;
  logic [RecBytesW-1:0] head_rec_len;
  logic [LenW-1:0] head_len;

  assign {head_sid, head_rec, head_offset, head_rec_off, head_rec_len, head_len} = req_head;

  // Segment span in positions
  sid_t sid;
  rec_t rec;
  logic [HbufAddrW-1:0] msg_offset;
  logic first_seg;
  logic [PosW-1:0] pos_start;
  logic [PosW-1:0] pos_end;
  logic [PosW-1:0] tag_pos;
  logic [15:0] rec_field;
  logic [3:0] ct_lane;

  always_ff @(posedge clk) begin
    if (start) begin
      sid <= head_sid;
      rec <= head_rec;
      msg_offset <= head_offset;
      first_seg <= (head_rec_off == '0);
      pos_start <= PosW'(head_rec_off) + PosW'(Lead);
      pos_end <= PosW'(head_rec_off) + PosW'(head_len) + PosW'(Lead);
      tag_pos <= PosW'(head_rec_len) + PosW'(Lead + HdrBytes + 1);
      rec_field <= 16'(head_rec_len) + 16'(TlsOverhead - HdrBytes);
      ct_lane <= head_rec_len[3:0];
    end
  end

  // Ciphertext part of the span, and whether the tag is finished or sent here
  logic [PosW-1:0] ct_start;
  logic [PosW-1:0] ct_end;
  logic has_ct;
  logic last_ct;
  logic need_tag;
  logic [WordW-1:0] word_first;
  logic [WordW-1:0] word_end;
  logic [WordW-1:0] tag_word;

  always_ff @(posedge clk) begin
    if (state == SEAL_SPAN) begin
      ct_start <= (pos_start < PosW'(16)) ? PosW'(16) : pos_start;
      ct_end <= (pos_end < tag_pos) ? pos_end : tag_pos;
      has_ct <= (pos_start < tag_pos) && (pos_end > PosW'(16));
      last_ct <= (pos_start < tag_pos) && (tag_pos <= pos_end);
      need_tag <= (pos_end > tag_pos);
      word_first <= WordW'(pos_start >> 4);
      word_end <= WordW'((pos_end - 1'b1) >> 4) + 1'b1;
      tag_word <= WordW'(tag_pos >> 4);
    end
  end

  // Blocks to encrypt, and the lanes of the content type and the tag
  logic [WordW-1:0] ct_first;
  job_blocks_t ct_count;
  logic [WordW-1:0] ct_final;
  logic feed_end;
  logic [15:0] keep_lanes;
  logic [15:0] type_lanes;
  logic [3:0] tag_shift;

  always_ff @(posedge clk) begin
    if (state == SEAL_BLOCKS) begin
      ct_first <= WordW'(ct_start >> 4);
      ct_count <= has_ct ? job_blocks_t'(((ct_end - 1'b1) >> 4) - (ct_start >> 4) + 1'b1) : '0;
      ct_final <= WordW'((tag_pos - 1'b1) >> 4);
      feed_end <= (ct_end == tag_pos) || (ct_end[3:0] == 4'd0);
      for (int q = 0; q < 16; q++) begin
        keep_lanes[q] <= (4'(q) < ct_lane);
        type_lanes[q] <= (4'(q) == ct_lane);
      end
      tag_shift <= tag_pos[3:0];
    end
  end

  // Segment progress
  logic hdr_pend;
  logic aad_pend;
  logic mask_job_pend;
  logic data_job_pend;
  logic mask_pend;
  logic len_pend;
  logic tag_wait;
  logic tag_load;
  logic tag_ok;
  logic wide_ok;
  logic hold_valid;
  logic [WordW-1:0] ct_left;
  logic [WordW-1:0] ct_word;
  logic [WordW-1:0] out_word;
  logic [WordW-1:0] read_left;
  logic [HbufWordW-1:0] read_addr;
  logic [PtCountW-1:0] pt_outstanding;
  logic pt_lead;
  logic pt_first;

  logic hs_in_valid;
  logic hs_in_ready;
  logic hs_in_first;
  logic hs_in_last;
  logic [127:0] hs_in_data;

  logic pt_empty;
  logic [127:0] pt_head;
  logic pt_pop;

  logic take_hdr;
  logic take_ct;
  logic take_len;
  logic take_tag;
  logic ct_feed;
  logic ct_hold;
  logic ks_take_mask;
  logic tag_pulse;
  logic done;

  logic [127:0] mask_q;
  logic [127:0] tag_q;
  logic [255:0] tag_wide;
  logic [127:0] hold_data;
  logic [127:0] ct_data;
  logic [127:0] tag_part;

  // Header word and the GHASH blocks around the ciphertext
  logic [127:0] hdr_word;
  logic [127:0] aad_block;
  logic [127:0] len_block;
  logic [63:0] ct_bits;

  assign hdr_word  = {rec_field[7:0], rec_field[15:8], 8'h03, 8'h03, 8'h17, 88'h0};
  assign aad_block = {88'h0, rec_field[7:0], rec_field[15:8], 8'h03, 8'h03, 8'h17};
  assign ct_bits   = 64'(tag_pos - PosW'(16)) << 3;

  always_comb begin
    len_block = '0;
    len_block[63:56] = 8'(8 * HdrBytes);
    for (int b = 0; b < 8; b++) begin
      len_block[64+8*b+:8] = ct_bits[63-8*b-:8];
    end
  end

  // Pick the step of this cycle
  assign ct_feed = (ct_left != WordW'(1)) || feed_end;
  assign ct_hold = need_tag && (ct_word == tag_word);
  assign ks_take_mask = mask_pend && ks_job.data_valid;

  always_comb begin
    take_hdr = 1'b0;
    take_ct  = 1'b0;
    take_len = 1'b0;
    take_tag = 1'b0;
    if (state == SEAL_RUN) begin
      if (hdr_pend) begin
        take_hdr = !aad_pend || hs_in_ready;
      end else if (ct_left != '0) begin
        take_ct = !pt_empty && ks_job.data_valid && !mask_pend && (!ct_feed || hs_in_ready);
      end else begin
        take_len = len_pend && !mask_pend && hs_in_ready;
        take_tag = (out_word != word_end) && wide_ok;
      end
    end
  end

  assign pt_pop = take_ct;
  assign ks_job.data_ready = mask_pend || take_ct;

  // Encrypt the head block, with the content type and zeros past the message
  always_comb begin
    for (int q = 0; q < 16; q++) begin
      if (ct_word != ct_final || keep_lanes[q]) begin
        ct_data[8*q+:8] = pt_head[8*q+:8] ^ ks_job.data[8*q+:8];
      end else if (type_lanes[q]) begin
        ct_data[8*q+:8] = 8'h17 ^ ks_job.data[8*q+:8];
      end else begin
        ct_data[8*q+:8] = 8'h00;
      end
    end
  end

  always_comb begin
    if (out_word == tag_word) begin
      tag_part = tag_wide[127:0];
    end else if (out_word == tag_word + 1'b1) begin
      tag_part = tag_wide[255:128];
    end else begin
      tag_part = '0;
    end
  end

  assign tag_pulse = tag_wait && hs_tag.tag_valid;
  assign done = (state == SEAL_RUN) && !hdr_pend && (ct_left == '0) && !len_pend && !tag_wait &&
      !hold_valid && (out_word == word_end);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SEAL_IDLE;
    end else begin
      unique case (state)
        SEAL_IDLE:   if (start) state <= SEAL_SPAN;
        SEAL_SPAN:   state <= SEAL_BLOCKS;
        SEAL_BLOCKS: state <= SEAL_RUN;
        SEAL_RUN:    if (done) state <= SEAL_IDLE;
        default:     state <= SEAL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hdr_pend <= 1'b0;
      aad_pend <= 1'b0;
      mask_job_pend <= 1'b0;
      data_job_pend <= 1'b0;
      mask_pend <= 1'b0;
      len_pend <= 1'b0;
      tag_wait <= 1'b0;
      tag_load <= 1'b0;
      tag_ok <= 1'b0;
      wide_ok <= 1'b0;
      hold_valid <= 1'b0;
      ct_left <= '0;
      read_left <= '0;
    end else if (state == SEAL_BLOCKS) begin
      hdr_pend <= (word_first == '0);
      aad_pend <= first_seg;
      mask_job_pend <= last_ct;
      data_job_pend <= has_ct;
      mask_pend <= last_ct;
      len_pend <= last_ct;
      tag_wait <= last_ct;
      tag_load <= need_tag && !last_ct;
      tag_ok <= 1'b0;
      wide_ok <= 1'b0;
      hold_valid <= 1'b0;
      ct_left <= has_ct ? WordW'((ct_end - 1'b1) >> 4) - WordW'(ct_start >> 4) + 1'b1 : '0;
      read_left <= has_ct ?
          WordW'((ct_end - 1'b1) >> 4) - WordW'(ct_start >> 4) + 1'b1 +
          WordW'(msg_offset[3:0] != 4'd0) : '0;
    end else begin
      if (take_hdr) begin
        hdr_pend <= 1'b0;
        aad_pend <= 1'b0;
      end
      if (ks_job.valid && ks_job.ready) begin
        if (mask_job_pend) begin
          mask_job_pend <= 1'b0;
        end else begin
          data_job_pend <= 1'b0;
        end
      end
      if (ks_take_mask) begin
        mask_pend <= 1'b0;
      end
      if (take_len) begin
        len_pend <= 1'b0;
      end
      if (tag_pulse) begin
        tag_wait <= 1'b0;
        tag_ok   <= 1'b1;
      end
      if (tag_load) begin
        tag_load <= 1'b0;
        tag_ok   <= 1'b1;
      end
      wide_ok <= tag_ok;
      if (take_ct && ct_hold) begin
        hold_valid <= 1'b1;
      end else if (take_tag) begin
        hold_valid <= 1'b0;
      end
      if (take_ct) begin
        ct_left <= ct_left - 1'b1;
      end
      if (pt_req && pt_gnt) begin
        read_left <= read_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == SEAL_BLOCKS) begin
      ct_word  <= WordW'(ct_start >> 4);
      out_word <= word_first;
    end else begin
      if (take_ct) begin
        ct_word <= ct_word + 1'b1;
      end
      if (take_hdr || (take_ct && !ct_hold) || take_tag) begin
        out_word <= out_word + 1'b1;
      end
    end
    if (ks_take_mask) begin
      mask_q <= ks_job.data;
    end
    if (take_ct && ct_hold) begin
      hold_data <= ct_data;
    end else if (take_tag) begin
      hold_data <= '0;
    end else if (state == SEAL_BLOCKS) begin
      hold_data <= '0;
    end
  end

  // Keystream jobs: E_K(J0) first when the tag is finished here
  assign ks_job.valid = (state == SEAL_RUN) && (mask_job_pend || data_job_pend);
  assign ks_job.sid = sid;
  assign ks_job.rec = rec;
  assign ks_job.ctr = mask_job_pend ? 32'd1 : 32'(ct_first) + 32'd1;
  assign ks_job.blocks = mask_job_pend ? job_blocks_t'(1) : ct_count;

  // Read the plaintext, at most PtDepth blocks ahead of the cipher. The first
  // word of a message that starts inside a word makes no block of its own, so
  // it takes no credit.
  assign pt_req = (state == SEAL_RUN) && (read_left != '0) && (pt_outstanding < PtCountW'(PtDepth));
  assign pt_addr = read_addr;

  always_ff @(posedge clk) begin
    if (state == SEAL_BLOCKS) begin
      read_addr <= HbufWordW'((msg_offset + {HbufWordW'(ct_start >> 4) - 1'b1, 4'h0}) >> 4);
    end else if (pt_req && pt_gnt) begin
      read_addr <= read_addr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pt_outstanding <= '0;
      pt_lead <= 1'b0;
    end else if (state == SEAL_BLOCKS) begin
      pt_outstanding <= '0;
      pt_lead <= (msg_offset[3:0] != 4'd0);
    end else begin
      pt_outstanding <= pt_outstanding + PtCountW'(pt_req && pt_gnt && !pt_lead) -
          PtCountW'(pt_pop);
      if (pt_req && pt_gnt) begin
        pt_lead <= 1'b0;
      end
    end
  end

  // Realign the plaintext to message block boundaries
  logic [AxiDataW-1:0] pt_prev;
  logic pt_push;
  logic [127:0] pt_block;
  logic [2*AxiDataW-1:0] pt_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  logic pt_full;
  logic [PtCountW-1:0] pt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pt_pair  = {pt_rdata, pt_prev};
  assign pt_push  = pt_rvalid && ((msg_offset[3:0] == 4'd0) || !pt_first);
  assign pt_block = 128'(pt_pair >> {msg_offset[3:0], 3'b000});

  always_ff @(posedge clk) begin
    if (rst || state == SEAL_BLOCKS) begin
      pt_first <= 1'b1;
    end else if (pt_rvalid) begin
      pt_first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pt_rvalid) begin
      pt_prev <= pt_rdata;
    end
  end

  mz_fifo #(
      .Width(128),
      .Depth(PtDepth)
  ) u_pt_fifo (
      .clk  (clk),
      .rst  (rst),
      .push (pt_push),
      .wdata((msg_offset[3:0] == 4'd0) ? pt_rdata : pt_block),
      .pop  (pt_pop),
      .rdata(pt_head),
      .empty(pt_empty),
      .full (pt_full),
      .count(pt_count)
  );

  // Tag of the record, kept per session for a segment that starts inside it
  logic store_re;
  logic [127:0] store_rdata;

  assign store_re = (state == SEAL_BLOCKS);

  mz_ram_1r1w #(
      .Depth(CfgSessions),
      .Width(128)
  ) u_tag_store (
      .clk(clk),
      .we(tag_pulse),
      .waddr(SessW'(sid)),
      .wdata(hs_tag.tag),
      .re(store_re),
      .raddr(SessW'(sid)),
      .rdata(store_rdata)
  );

  always_ff @(posedge clk) begin
    if (tag_pulse) begin
      tag_q <= hs_tag.tag;
    end else if (tag_load) begin
      tag_q <= store_rdata;
    end
    if (tag_ok) begin
      tag_wide <= {128'h0, tag_q} << {tag_shift, 3'b000};
    end
  end

  // Words to the staging buffer
  always_ff @(posedge clk) begin
    if (rst) begin
      word_valid <= 1'b0;
    end else begin
      word_valid <= take_hdr || (take_ct && !ct_hold) || take_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (take_hdr) begin
      word_data <= hdr_word;
    end else if (take_ct) begin
      word_data <= ct_data;
    end else begin
      word_data <= hold_data | tag_part;
    end
  end

  // GHASH blocks: AAD, ciphertext, then the length block with E_K(J0)
  always_comb begin
    hs_in_valid = (take_hdr && aad_pend) || (take_ct && ct_feed) || take_len;
    hs_in_first = take_hdr && aad_pend;
    hs_in_last  = take_len;
    if (take_hdr) begin
      hs_in_data = aad_block;
    end else if (take_ct) begin
      hs_in_data = ct_data;
    end else begin
      hs_in_data = len_block;
    end
  end

  logic [HsW-1:0] hs_out;
  logic [  127:0] hs_out_mask;

  mz_skid #(
      .Width(HsW)
  ) u_hs_out (
      .clk(clk),
      .rst(rst),
      .in_valid(hs_in_valid),
      .in_ready(hs_in_ready),
      .in_data({sid, hs_in_first, hs_in_last, hs_in_data, mask_q}),
      .out_valid(hs_tag.valid),
      .out_ready(hs_tag.ready),
      .out_data(hs_out)
  );

  assign {hs_tag.sid, hs_tag.first, hs_tag.last, hs_tag.data, hs_out_mask} = hs_out;
  assign hs_tag.mask = hs_out_mask;

  // The tag belongs to the one record in flight, and blocks are counted here
  logic unused_status;
  assign unused_status = ^{hs_tag.tag_sid, ks_job.data_last};
endmodule
