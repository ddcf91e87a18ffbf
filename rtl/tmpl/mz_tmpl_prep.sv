// Prepare buffers and payload requests

module mz_tmpl_prep
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic init_done,

    // Preparations taken by the patch engine
    input logic prep_accept,
    input prep_id_t prep_id,
    input tmpl_t prep_tmpl,
    input logic prep_tls,
    output prep_tag_t prep_tag,

    // Results of the patch engine
    input logic fill_valid,
    input prep_tag_t fill_tag,
    input fire_slot_t fill_data,
    input logic info_in_valid,
    input prep_tag_t info_in_tag,
    input logic [TmplLenW-1:0] info_in_len,
    input logic [15:0] info_in_sum,
    input ctr_mask_t info_in_ctr_mask,
    input logic [TodW-1:0] info_in_tod,

    mz_tpl_rd_if.src tpl_rd,

    // Fire slots of the payload stream
    output logic alloc_valid,
    output logic [FireSlots-1:0] alloc_slot,
    output tmpl_t alloc_tmpl,
    output logic [TmplLenW-1:0] alloc_len,
    output logic stream_fill_valid,
    output logic [FireSlots-1:0] stream_fill_slot,
    output fire_slot_t stream_fill_data,
    input logic slot_done
);
  localparam int unsigned OutstandW = $clog2(FireSlots + 1);
  localparam int unsigned PtrW = $clog2(FireSlots);

  typedef struct packed {
    logic [TmplLenW-1:0] len;
    logic [15:0] sum;
    ctr_mask_t ctr_mask;
    logic [TodW-1:0] tod;
  } prep_info_t;

  // Buffers of each ID
  prep_round_t round[PrepIds];
  logic [PrepIds-1:0] fill_ok;
  logic [PrepIds-1:0] info_ok;
  tmpl_t tmpl_buf[PrepIds];
  fire_slot_t fill_buf[PrepIds];
  prep_info_t info_buf[PrepIds];

  // Taken payload requests, oldest first
  prep_id_t req_id_q[FireSlots];
  logic [FireSlots-1:0] req_slot_q[FireSlots];
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] alloc_ptr;
  logic [PtrW-1:0] info_ptr;
  logic [OutstandW-1:0] to_alloc;
  logic [OutstandW-1:0] to_info;
  logic [OutstandW-1:0] outstanding;
  logic [FireSlots-1:0] next_slot;

  logic req_accept;
  logic alloc_go;
  logic info_go;
  prep_id_t alloc_id;
  prep_id_t info_id;

  // Count the requests of each ID, so that a replaced request writes nothing
  assign prep_tag = '{id: prep_id, round: round[prep_id] + 1'b1};

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < PrepIds; i++) begin
        round[i] <= '0;
      end
      fill_ok <= '0;
      info_ok <= '0;
    end else begin
      for (int i = 0; i < PrepIds; i++) begin
        if (prep_accept && (prep_id == prep_id_t'(i))) begin
          round[i]   <= round[i] + 1'b1;
          fill_ok[i] <= 1'b0;
          info_ok[i] <= 1'b0;
        end else begin
          if (fill_valid && (fill_tag.id == prep_id_t'(i)) && (fill_tag.round == round[i])) begin
            fill_ok[i] <= 1'b1;
          end
          if (info_in_valid && (info_in_tag.id == prep_id_t'(i)) &&
              (info_in_tag.round == round[i])) begin
            info_ok[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Each ID's buffer is its own register, written by a decoded enable
  always_ff @(posedge clk) begin
    for (int i = 0; i < PrepIds; i++) begin
      if (prep_accept && (prep_id == prep_id_t'(i))) begin
        tmpl_buf[i] <= prep_tmpl;
      end
      if (fill_valid && (fill_tag.id == prep_id_t'(i))) begin
        fill_buf[i] <= fill_data;
      end
      if (info_in_valid && (info_in_tag.id == prep_id_t'(i))) begin
        info_buf[i] <= '{
            len: info_in_len,
            sum: info_in_sum,
            ctr_mask: info_in_ctr_mask,
            tod: info_in_tod
        };
      end
    end
  end

  // Report each preparation a cycle after it is taken
  always_ff @(posedge clk) begin
    if (rst) begin
      tpl_rd.prep_taken <= 1'b0;
    end else begin
      tpl_rd.prep_taken <= prep_accept;
    end
    tpl_rd.prep_id  <= prep_id;
    tpl_rd.prep_tls <= prep_tls;
  end

  // Take a payload request while a stream slot is free
  logic [OutstandW-1:0] outstanding_next;

  assign req_accept = tpl_rd.req_valid && tpl_rd.req_ready;
  assign outstanding_next = outstanding + OutstandW'(req_accept) - OutstandW'(slot_done);

  always_ff @(posedge clk) begin
    if (rst) begin
      tpl_rd.req_ready <= 1'b0;
    end else begin
      tpl_rd.req_ready <= init_done && (outstanding_next < OutstandW'(FireSlots));
    end
  end

  // Give the stream its slot once the ID's fields are in
  assign alloc_id = req_id_q[alloc_ptr];
  assign info_id = req_id_q[info_ptr];
  assign alloc_go = (to_alloc != '0) && fill_ok[alloc_id];
  assign info_go = (to_info != '0) && (to_alloc != to_info || alloc_go) && info_ok[info_id];

  assign alloc_valid = alloc_go;
  assign alloc_slot = req_slot_q[alloc_ptr];
  assign alloc_tmpl = tmpl_buf[alloc_id];
  assign alloc_len = fill_buf[alloc_id].len;
  assign stream_fill_valid = alloc_go;
  assign stream_fill_slot = req_slot_q[alloc_ptr];
  assign stream_fill_data = fill_buf[alloc_id];

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr <= '0;
      alloc_ptr <= '0;
      info_ptr <= '0;
      to_alloc <= '0;
      to_info <= '0;
      outstanding <= '0;
      next_slot <= FireSlots'(1);
    end else begin
      outstanding <= outstanding_next;
      to_alloc <= to_alloc + OutstandW'(req_accept) - OutstandW'(alloc_go);
      to_info <= to_info + OutstandW'(req_accept) - OutstandW'(info_go);
      if (req_accept) begin
        wr_ptr <= wr_ptr + 1'b1;
        next_slot <= {next_slot[FireSlots-2:0], next_slot[FireSlots-1]};
      end
      if (alloc_go) begin
        alloc_ptr <= alloc_ptr + 1'b1;
      end
      if (info_go) begin
        info_ptr <= info_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_id_q[wr_ptr]   <= tpl_rd.req_id;
      req_slot_q[wr_ptr] <= next_slot;
    end
  end

  // Payload facts, in request order
  always_ff @(posedge clk) begin
    if (rst) begin
      tpl_rd.info_valid <= 1'b0;
    end else begin
      tpl_rd.info_valid <= info_go;
    end
    tpl_rd.info_len <= info_buf[info_id].len;
    tpl_rd.info_sum <= info_buf[info_id].sum;
    tpl_rd.info_ctr_mask <= info_buf[info_id].ctr_mask;
    tpl_rd.info_tod_bcd <= info_buf[info_id].tod;
  end

  // The frame builder checks the template against its job
  logic unused_req;
  assign unused_req = ^{tpl_rd.req_tmpl, tpl_rd.req_sid};
endmodule
