// Command queue and decoder

module mz_host_cmdq
  import mz_pkg::*;
#(
    parameter  int unsigned Depth  = 128,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst,
    input logic accept_en,

    // Words from the command window
    input logic push,
    input logic [AxiDataW-1:0] push_data,
    output logic full,
    output logic [15:0] space,
    output logic empty,

    mz_cmd_if.src cmd_trig,
    mz_cmd_if.src cmd_tmpl,
    mz_cmd_if.src cmd_sess,

    // Completions taken by the event merger, one bit per unit
    input logic [2:0] done_taken,

    // Completion of a command that no unit sees
    output logic local_valid,
    input logic local_ready,
    output tag_t local_tag,
    output opcode_e local_opcode,
    output status_e local_status
);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  typedef enum logic [1:0] {
    UNIT_TRIG  = 2'd0,
    UNIT_TMPL  = 2'd1,
    UNIT_SESS  = 2'd2,
    UNIT_LOCAL = 2'd3
  } unit_e;

  typedef enum logic [1:0] {
    DEC_HEAD  = 2'd0,
    DEC_BODY  = 2'd1,
    DEC_READY = 2'd2
  } dec_state_e;

  // Queue storage
  logic [AddrW-1:0] write_ptr;
  logic [AddrW-1:0] read_ptr;
  logic [CountW-1:0] ram_count;
  logic ram_read;
  logic read_inflight;
  logic [AxiDataW-1:0] ram_rdata;

  logic pf_pop;
  logic [AxiDataW-1:0] pf_word;
  logic pf_empty;
  logic pf_full;
  logic [PrefetchCountW-1:0] pf_count;

  assign full  = (ram_count == CountW'(Depth));
  assign space = 16'(CountW'(Depth) - ram_count);

  mz_ram_1r1w #(
      .Depth(Depth),
      .Width(AxiDataW)
  ) u_ram (
      .clk(clk),
      .we(push),
      .waddr(write_ptr),
      .wdata(push_data),
      .re(ram_read),
      .raddr(read_ptr),
      .rdata(ram_rdata)
  );

  // Keep the prefetch buffer topped up, counting the word leaving this cycle
  assign ram_read = (ram_count != '0)
      && ((pf_count - PrefetchCountW'(pf_pop) + PrefetchCountW'(read_inflight))
          < PrefetchCountW'(PrefetchDepth));

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      read_inflight <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      ram_count <= ram_count + CountW'(push) - CountW'(ram_read);
      read_inflight <= ram_read;
    end
  end

  mz_fifo #(
      .Width(AxiDataW),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk  (clk),
      .rst  (rst),
      .push (read_inflight),
      .wdata(ram_rdata),
      .pop  (pf_pop),
      .rdata(pf_word),
      .empty(pf_empty),
      .full (pf_full),
      .count(pf_count)
  );

  // Check a head word: where it goes, how many words it takes, and its status
  cmd_head_t head;
  cmd_tmpl_load_t head_load;
  unit_e head_unit;
  status_e head_status;
  logic [7:0] head_take;
  logic [3:0] load_words;
  logic length_ok;

  assign head = cmd_head_t'(pf_word);
  assign head_load = cmd_tmpl_load_t'(pf_word);

  always_comb begin
    if (head_load.npatch == 4'd0) load_words = 4'd1;
    else if (head_load.npatch <= 4'd4) load_words = 4'd2;
    else load_words = 4'd3;
  end

  always_comb begin
    head_unit   = UNIT_LOCAL;
    head_status = ST_OK;
    length_ok   = 1'b0;
    head_take   = (head.words == 8'd0) ? 8'd1 : head.words;
    unique case (head.opcode)
      OP_NOP: length_ok = (head.words == 8'd1);
      OP_SESS_INSTALL: begin
        head_unit = UNIT_SESS;
        length_ok = (head.words == 8'd8);
      end
      OP_SESS_HANDBACK, OP_HOST_SEND, OP_RAW_SEND: begin
        head_unit = UNIT_SESS;
        length_ok = (head.words == 8'd1);
      end
      OP_TMPL_LOAD: begin
        head_unit = UNIT_TMPL;
        // A patch count past the limit goes on, so the template unit can refuse it
        if (head_load.npatch > 4'(MaxPatches)) begin
          length_ok = (head.words >= 8'd1 && head.words <= 8'd3);
        end else begin
          length_ok = (head.words == 8'(load_words));
        end
      end
      OP_CTR_SET: begin
        head_unit = UNIT_TMPL;
        length_ok = (head.words == 8'd1);
      end
      OP_ARM, OP_MODIFY: begin
        head_unit = UNIT_TRIG;
        length_ok = (head.words == 8'd2);
      end
      OP_DISARM: begin
        head_unit = UNIT_TRIG;
        length_ok = (head.words == 8'd1);
      end
      default: begin
        head_status = ST_BAD_OPCODE;
      end
    endcase
    if (head_status == ST_OK && !length_ok) begin
      head_status = ST_BAD_LENGTH;
    end
    if (head_status != ST_OK) begin
      head_unit = UNIT_LOCAL;
    end
  end

  // Gather the words of one command
  dec_state_e state;
  logic [CmdMaxWords-1:0][AxiDataW-1:0] words;
  logic [3:0] nwords;
  logic [7:0] take;
  logic [7:0] index;
  unit_e unit;
  status_e status;
  logic [7:0] pend_count;
  unit_e pend_unit;
  logic dispatch_ok;
  logic dispatched;
  logic finished;

  assign pf_pop = !pf_empty && (state == DEC_HEAD || state == DEC_BODY);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= DEC_HEAD;
      index <= '0;
    end else begin
      unique case (state)
        DEC_HEAD: begin
          if (pf_pop) begin
            state <= (head_take == 8'd1) ? DEC_READY : DEC_BODY;
            index <= 8'd1;
          end
        end
        DEC_BODY: begin
          if (pf_pop) begin
            if (index == take - 8'd1) begin
              state <= DEC_READY;
            end
            index <= index + 8'd1;
          end
        end
        DEC_READY: begin
          if (finished) begin
            state <= DEC_HEAD;
          end
        end
        default: state <= DEC_HEAD;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == DEC_HEAD && pf_pop) begin
      nwords <= 4'(head_take);
      take   <= head_take;
      unit   <= head_unit;
      status <= head_status;
    end
  end

  // Stage each popped word for a cycle before it enters words. The pop
  // would otherwise steer all 1,024 bits of words in the cycle it is decided.
  logic stage_valid;
  logic stage_head;
  logic [2:0] stage_index;
  logic [AxiDataW-1:0] stage_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= pf_pop && (state == DEC_HEAD || index < 8'(CmdMaxWords));
    end
  end

  always_ff @(posedge clk) begin
    stage_head  <= (state == DEC_HEAD);
    stage_index <= index[2:0];
    stage_word  <= pf_word;
  end

  always_ff @(posedge clk) begin
    if (stage_valid && stage_head) begin
      words <= '0;
      words[0] <= stage_word;
    end else if (stage_valid) begin
      words[stage_index] <= stage_word;
    end
  end

  // Dispatch in queue order: a unit takes commands back to back, another
  // unit waits until every earlier command has completed
  assign dispatch_ok = accept_en && (state == DEC_READY) && !stage_valid
      && ((pend_count == '0) || (pend_unit == unit && unit != UNIT_LOCAL));

  assign cmd_trig.valid = dispatch_ok && (unit == UNIT_TRIG);
  assign cmd_tmpl.valid = dispatch_ok && (unit == UNIT_TMPL);
  assign cmd_sess.valid = dispatch_ok && (unit == UNIT_SESS);
  assign cmd_trig.words = words;
  assign cmd_tmpl.words = words;
  assign cmd_sess.words = words;
  assign cmd_trig.nwords = nwords;
  assign cmd_tmpl.nwords = nwords;
  assign cmd_sess.nwords = nwords;

  cmd_head_t held_head;

  assign held_head = cmd_head_t'(words[0]);
  assign local_valid = dispatch_ok && (unit == UNIT_LOCAL);
  assign local_tag = held_head.tag;
  assign local_opcode = held_head.opcode;
  assign local_status = status;

  assign dispatched = (cmd_trig.valid && cmd_trig.ready) || (cmd_tmpl.valid && cmd_tmpl.ready)
      || (cmd_sess.valid && cmd_sess.ready);
  assign finished = dispatched || (local_valid && local_ready);

  // Count commands out at one unit
  logic [3:0] unit_done;
  logic completed;

  assign unit_done = {1'b0, done_taken};
  assign completed = (pend_count != '0) && unit_done[pend_unit];

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_count <= '0;
      pend_unit  <= UNIT_LOCAL;
    end else begin
      pend_count <= pend_count + 8'(dispatched) - 8'(completed);
      if (dispatched) begin
        pend_unit <= unit;
      end
    end
  end

  assign empty = (ram_count == '0) && !read_inflight && pf_empty && (state == DEC_HEAD);

  // Fields checked by the units, not here
  logic unused_fields;

  assign unused_fields = ^{pf_full, head.body, head.tag, head_load, held_head};
endmodule
