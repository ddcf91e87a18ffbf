// TLS record payload of a fire: header, ciphertext, content type and tag

module mz_txb_tls
  import mz_pkg::*;
  import mz_aes_pkg::*;
(
    input logic clk,
    input logic rst,

    // Head frame, a TLS fire when active is set
    input logic active,
    input sid_t sid,
    input logic rec_slot,
    input logic [TmplLenW-1:0] body_len,
    input logic tag_valid,
    input logic [127:0] gcm_tag,
    input logic frame_end,

    // Patched plaintext of the template
    input logic pt_valid,
    input logic [MacDataW-1:0] pt_data,
    output logic pt_ready,

    mz_ks_rd_if.reader ks_fire,

    // Record bytes, payload byte 0 in lane 0
    output logic pay_valid,
    output logic [MacDataW-1:0] pay_data,
    input logic pay_pop
);
  localparam int unsigned Lanes = MacDataW / 8;
  localparam int unsigned HdrBytes = 5;
  localparam int unsigned KsDepth = 4;
  localparam int unsigned KsPtrW = $clog2(KsDepth);
  localparam int unsigned KsCountW = $clog2(KsDepth + 1);
  localparam int unsigned PosW = 10;
  localparam int unsigned BeatW = PosW - 3;

  // Record layout of the head frame
  logic [PosW-1:0] len;
  logic [15:0] rec_len;
  logic [KsBlockW-1:0] last_block;
  logic [BeatW-1:0] last_beat;
  logic [BeatW-1:0] last_ks_beat;

  assign len = PosW'(body_len);
  assign rec_len = 16'(body_len) + 16'd17;
  assign last_block = KsBlockW'(body_len >> 4) + KsBlockW'(1);
  assign last_beat = BeatW'((len + PosW'(TlsOverhead) - PosW'(1)) >> 3);
  assign last_ks_beat = BeatW'(len >> 3);

  // Keystream blocks, fetched ahead in order
  logic [KsBlockW-1:0] next_block;
  logic [KsReadLatency-1:0] pipe_valid;
  logic [KsReadLatency-1:0] pipe_epoch;
  logic epoch;
  block_t ks_buf[KsDepth];
  logic [KsPtrW-1:0] ks_wr;
  logic [KsPtrW-1:0] ks_rd;
  logic [KsCountW-1:0] ks_count;
  logic [KsCountW-1:0] ks_flight;
  logic ks_push;
  logic ks_pop;
  logic ks_take;

  always_comb begin
    ks_flight = '0;
    for (int i = 0; i < KsReadLatency; i++) begin
      ks_flight = ks_flight + KsCountW'(pipe_valid[i]);
    end
  end

  assign ks_fire.req = active && !frame_end && (next_block <= last_block) &&
      (ks_count + ks_flight < KsCountW'(KsDepth));
  assign ks_fire.sid = sid;
  assign ks_fire.slot = rec_slot;
  assign ks_fire.block = next_block;
  assign ks_take = ks_fire.req && ks_fire.gnt;
  assign ks_push = ks_fire.rsp && pipe_valid[KsReadLatency-1] &&
      (pipe_epoch[KsReadLatency-1] == epoch);

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_valid <= '0;
      epoch <= 1'b0;
      next_block <= KsBlockW'(1);
      ks_wr <= '0;
      ks_rd <= '0;
      ks_count <= '0;
    end else begin
      pipe_valid <= {pipe_valid[KsReadLatency-2:0], ks_take};
      if (frame_end) begin
        epoch <= !epoch;
        next_block <= KsBlockW'(1);
        ks_wr <= '0;
        ks_rd <= '0;
        ks_count <= '0;
      end else begin
        if (ks_take) begin
          next_block <= next_block + 1'b1;
        end
        if (ks_push) begin
          ks_wr <= ks_wr + 1'b1;
        end
        if (ks_pop) begin
          ks_rd <= ks_rd + 1'b1;
        end
        ks_count <= ks_count + KsCountW'(ks_push) - KsCountW'(ks_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_epoch <= {pipe_epoch[KsReadLatency-2:0], epoch};
    if (ks_push) begin
      ks_buf[ks_wr] <= ks_fire.data;
    end
  end

  // Record beats: beat k holds record bytes 8k to 8k+7 after the header
  logic [BeatW-1:0] r_beat;
  logic r_valid;
  logic [MacDataW-1:0] r_data;
  logic r_more;
  logic need_pt;
  logic need_ks;
  logic need_tag;
  logic produce;
  logic [MacDataW-1:0] r_next;
  logic [MacDataW-1:0] ks_half;

  assign r_more = active && (r_beat <= last_beat);
  assign need_pt = ({r_beat, 3'b000} < len);
  assign need_ks = (r_beat <= last_ks_beat);
  assign need_tag = ({r_beat, 3'b000} + PosW'(Lanes - 1) > len);
  assign produce = r_more && !frame_end && (!r_valid || pay_pop) && (!need_pt || pt_valid) &&
      (!need_ks || (ks_count != '0)) && (!need_tag || tag_valid);
  assign pt_ready = produce && need_pt;
  assign ks_pop = produce && need_ks && (r_beat[0] || (r_beat == last_ks_beat));
  assign ks_half = ks_buf[ks_rd][r_beat[0]*MacDataW+:MacDataW];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [PosW-1:0] pos;
      logic [3:0] tag_pos;
      pos = {r_beat, 3'b000} + PosW'(l);
      tag_pos = 4'(pos - len - PosW'(1));
      if (pos < len) begin
        r_next[8*l+:8] = pt_data[8*l+:8] ^ ks_half[8*l+:8];
      end else if (pos == len) begin
        r_next[8*l+:8] = 8'h17 ^ ks_half[8*l+:8];
      end else if (pos <= len + PosW'(16)) begin
        r_next[8*l+:8] = gcm_tag[tag_pos[3:0]*8+:8];
      end else begin
        r_next[8*l+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || frame_end) begin
      r_beat  <= '0;
      r_valid <= 1'b0;
    end else begin
      if (produce) begin
        r_beat <= r_beat + 1'b1;
      end
      if (produce) begin
        r_valid <= 1'b1;
      end else if (pay_pop) begin
        r_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (produce) begin
      r_data <= r_next;
    end
  end

  // Payload beats lag the record by the five header bytes
  logic first;
  logic [8*HdrBytes-1:0] carry;
  logic [8*HdrBytes-1:0] low;

  assign low = first ? {rec_len[7:0], rec_len[15:8], 8'h03, 8'h03, 8'h17} : carry;
  assign pay_valid = active && r_valid;
  assign pay_data = {r_data[8*(Lanes-HdrBytes)-1:0], low};

  always_ff @(posedge clk) begin
    if (rst || frame_end) begin
      first <= 1'b1;
    end else if (pay_pop) begin
      first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pay_pop) begin
      carry <= r_data[MacDataW-1-:8*HdrBytes];
    end
  end

  // Slot status events concern the precompute, not the frame builder
  logic unused_status;
  assign unused_status = ^{ks_fire.clear, ks_fire.clear_sid, ks_fire.clear_slot, ks_fire.built,
                           ks_fire.built_sid, ks_fire.built_slot, ks_fire.built_rec};
endmodule
