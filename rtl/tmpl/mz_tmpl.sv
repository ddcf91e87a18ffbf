// Template unit

module mz_tmpl
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,
    input ptp_t ptp_time,
    mz_cmd_if.dst cmd,
    mz_done_if.src done,
    mz_hbuf_rd_if.reader hbuf,
    mz_bind_if.src binding,
    mz_prep_if.dst prep,
    mz_tpl_rd_if.src tpl_rd,
    mz_ctr_if.dst ctr,
    mz_install_if.dst install,
    mz_gh_tmpl_if.tmpl gh_tmpl,
    mz_gh_fix_if.src gh_fix
);
  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_LOAD,
    CMD_SET,
    CMD_DONE
  } cmd_state_e;

  cmd_state_e cmd_state;
  tag_t cmd_tag;
  opcode_e cmd_opcode;
  cmd_head_t cmd_word0;
  logic cmd_accept;
  logic done_is_load;
  logic [CfgSessions-1:0] installed;

  // Load engine
  logic load_start;
  logic load_done;
  status_e load_status;
  logic [63:0] load_detail;
  tmpl_t load_tmpl;
  sid_t load_sid;
  ctr_mask_t load_ctr_mask;
  logic [TmplLenW-1:0] load_len;

  // Counter engine
  logic set_start;
  logic set_done;
  status_e set_status;
  cmd_ctr_set_t set_cmd;
  logic ctr_rd_en;
  sid_t ctr_rd_sid;
  ctr_word_t ctr_rd_word;
  logic [AppCtrs-1:0][CtrAddW-1:0] ctr_rd_pend;
  logic ctr_busy;

  // Store ports
  logic [RowW-1:0] row_rdata;
  logic row_wr_req;
  logic [RowAddrW-1:0] row_wr_addr;
  logic [RowW-1:0] row_wr_data;
  logic row_wr_gnt;
  logic row_pre_en;
  logic [RowAddrW-1:0] row_pre_addr;
  logic row_pre_gnt;
  logic desc_fire_en;
  logic [DescAddrW-1:0] desc_fire_addr;
  logic desc_load_req;
  logic desc_load_we;
  logic [DescAddrW-1:0] desc_load_addr;
  tmpl_desc_t desc_load_wdata;
  logic desc_load_gnt;
  tmpl_desc_t desc_rdata;

  // Fire path
  logic tod_ok;
  logic [TodW-1:0] tod_bcd;
  logic alloc_valid;
  logic [FireSlots-1:0] alloc_slot;
  tmpl_t alloc_tmpl;
  logic [TmplLenW-1:0] alloc_len;
  logic stream_fill_valid;
  logic [FireSlots-1:0] stream_fill_slot;
  fire_slot_t stream_fill_data;
  logic slot_done;

  // Preparations
  prep_tag_t prep_tag;
  logic fill_valid;
  prep_tag_t fill_tag;
  fire_slot_t fill_data;
  logic info_valid;
  prep_tag_t info_tag;
  logic [TmplLenW-1:0] info_len;
  logic [15:0] info_sum;
  ctr_mask_t info_ctr_mask;
  logic [TodW-1:0] info_tod;

  // TLS: rows for the precompute, patched blocks for the correction
  logic stream_rd_en;
  logic stream_rd_pick;
  logic [RowAddrW-1:0] stream_rd_addr;
  logic gh_row_q;
  logic [2:0] gh_quiet;
  field_t [MaxPatches-1:0] early_value;
  logic [MaxPatches-1:0][23:0] sum8_value;
  logic [MaxTmplBytes/16-1:0] load_blocks;
  logic [MaxTmplBytes/16-1:0] desc_load_blocks;

  assign stat.inc = '0;
  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop = 1'b0;

  // Sessions that templates may bind to
  always_ff @(posedge clk) begin
    if (rst) begin
      installed <= '0;
    end else if (install.valid && ({1'b0, install.sid} < (SidW + 1)'(CfgSessions))) begin
      installed[install.sid[SessAddrW-1:0]] <= install.active;
    end
  end

  // One command at a time, completed in order
  assign cmd.ready = init_done && (cmd_state == CMD_IDLE);
  assign cmd_accept = cmd.valid && cmd.ready;
  assign load_start = cmd_accept && (opcode_e'(cmd.words[0][7:0]) == OP_TMPL_LOAD);
  assign set_start = cmd_accept && (opcode_e'(cmd.words[0][7:0]) == OP_CTR_SET);
  assign set_cmd = cmd_ctr_set_t'(cmd.words[0]);
  assign cmd_word0 = cmd_head_t'(cmd.words[0]);

  // Reserved command bits
  logic unused_cmd;
  assign unused_cmd = ^{cmd_word0.body, cmd_word0.words, set_cmd.reserved, set_cmd.reserved_b,
                        set_cmd.tag, set_cmd.words, set_cmd.opcode};

  // Sequence one command. The reset comes last and takes the control state
  // alone, so that it gates no completion field.
  always_ff @(posedge clk) begin
    case (cmd_state)
      CMD_IDLE: begin
        if (cmd_accept) begin
          cmd_tag <= cmd_word0.tag;
          cmd_opcode <= cmd_word0.opcode;
          done_is_load <= load_start;
          if (load_start) begin
            cmd_state <= CMD_LOAD;
          end else if (set_start) begin
            cmd_state <= CMD_SET;
          end else begin
            done.valid <= 1'b1;
            done.tag <= cmd_word0.tag;
            done.opcode <= cmd_word0.opcode;
            done.status <= ST_BAD_OPCODE;
            done.detail <= '0;
            cmd_state <= CMD_DONE;
          end
        end
      end

      CMD_LOAD: begin
        if (load_done) begin
          done.valid <= 1'b1;
          done.tag <= cmd_tag;
          done.opcode <= cmd_opcode;
          done.status <= load_status;
          done.detail <= load_detail;
          cmd_state <= CMD_DONE;
        end
      end

      CMD_SET: begin
        if (set_done) begin
          done.valid <= 1'b1;
          done.tag <= cmd_tag;
          done.opcode <= cmd_opcode;
          done.status <= set_status;
          done.detail <= '0;
          cmd_state <= CMD_DONE;
        end
      end

      CMD_DONE: begin
        if (done.ready) begin
          done.valid <= 1'b0;
          cmd_state  <= CMD_IDLE;
        end
      end

      default: cmd_state <= CMD_IDLE;
    endcase

    if (rst) begin
      cmd_state  <= CMD_IDLE;
      done.valid <= 1'b0;
    end
  end

  // Announce the binding as the load completes
  assign binding.valid = done.valid && done.ready && done_is_load && (done.status == ST_OK);
  assign binding.tmpl = load_tmpl;
  assign binding.sid = load_sid;
  assign binding.ctr_mask = load_ctr_mask;
  assign binding.len = load_len;

  mz_tmpl_store u_store (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .row_rd_en(stream_rd_en),
      .row_rd_pick(stream_rd_pick),
      .row_rd_addr(stream_rd_addr),
      .row_rdata(row_rdata),
      .row_wr_req(row_wr_req),
      .row_wr_addr(row_wr_addr),
      .row_wr_data(row_wr_data),
      .row_wr_gnt(row_wr_gnt),
      .row_pre_en(row_pre_en),
      .row_pre_addr(row_pre_addr),
      .row_pre_gnt(row_pre_gnt),
      .desc_fire_en(desc_fire_en),
      .desc_fire_addr(desc_fire_addr),
      .desc_load_req(desc_load_req),
      .desc_load_we(desc_load_we),
      .desc_load_addr(desc_load_addr),
      .desc_load_wdata(desc_load_wdata),
      .desc_load_gnt(desc_load_gnt),
      .desc_rdata(desc_rdata)
  );

  mz_tmpl_load u_load (
      .clk(clk),
      .rst(rst),
      .start(load_start),
      .words(cmd.words),
      .nwords(cmd.nwords),
      .installed(installed),
      .tmpl_busy(binding.tmpl_busy),
      .done(load_done),
      .status(load_status),
      .detail(load_detail),
      .bind_tmpl(load_tmpl),
      .bind_sid(load_sid),
      .bind_ctr_mask(load_ctr_mask),
      .bind_len(load_len),
      .hbuf(hbuf),
      .row_wr_req(row_wr_req),
      .row_wr_addr(row_wr_addr),
      .row_wr_data(row_wr_data),
      .row_wr_gnt(row_wr_gnt),
      .desc_req(desc_load_req),
      .desc_we(desc_load_we),
      .desc_addr(desc_load_addr),
      .desc_wdata(desc_load_wdata),
      .desc_blocks(desc_load_blocks),
      .desc_gnt(desc_load_gnt),
      .desc_rdata(desc_rdata)
  );

  mz_tmpl_ctr u_ctr (
      .clk(clk),
      .rst(rst),
      .rd_en(ctr_rd_en),
      .rd_sid(ctr_rd_sid),
      .rd_word(ctr_rd_word),
      .rd_pend(ctr_rd_pend),
      .ctr(ctr),
      .zero_valid(install.valid && install.active),
      .zero_sid(install.sid),
      .zero_busy(ctr_busy),
      .set_start(set_start),
      .set_sid(set_cmd.sid),
      .set_ctr(set_cmd.ctr),
      .set_value(set_cmd.value),
      .set_done(set_done),
      .set_status(set_status)
  );

  mz_tmpl_tod u_tod (
      .clk(clk),
      .rst(rst),
      .ptp_time(ptp_time),
      .tod_offset(cfg.tod_offset),
      .next_ok(tod_ok),
      .sample_bcd(tod_bcd)
  );

  mz_tmpl_patch u_patch (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .req_valid(prep.valid),
      .req_ready(prep.ready),
      .req_tmpl(prep.tmpl),
      .req_sid(prep.sid),
      .req_tick(prep.tick),
      .req_ctr_ahead(prep.ctr_ahead),
      .req_tls(prep.tls),
      .req_tag(prep_tag),
      .tod_ok(tod_ok),
      .tod_bcd(tod_bcd),
      .ctr_rd_en(ctr_rd_en),
      .ctr_rd_sid(ctr_rd_sid),
      .ctr_rd_word(ctr_rd_word),
      .ctr_rd_pend(ctr_rd_pend),
      .ctr_busy(ctr_busy),
      .desc_rd_en(desc_fire_en),
      .desc_rd_addr(desc_fire_addr),
      .desc_rdata(desc_rdata),
      .info_valid(info_valid),
      .info_tag(info_tag),
      .info_len(info_len),
      .info_sum(info_sum),
      .info_ctr_mask(info_ctr_mask),
      .info_tod_bcd(info_tod),
      .fill_valid(fill_valid),
      .fill_tag(fill_tag),
      .fill_data(fill_data),
      .early_value(early_value),
      .sum8_value(sum8_value)
  );

  mz_tmpl_prep u_prep (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .prep_accept(prep.valid && prep.ready),
      .prep_id(prep.id),
      .prep_tmpl(prep.tmpl),
      .prep_tls(prep.tls),
      .prep_tag(prep_tag),
      .fill_valid(fill_valid),
      .fill_tag(fill_tag),
      .fill_data(fill_data),
      .info_in_valid(info_valid),
      .info_in_tag(info_tag),
      .info_in_len(info_len),
      .info_in_sum(info_sum),
      .info_in_ctr_mask(info_ctr_mask),
      .info_in_tod(info_tod),
      .tpl_rd(tpl_rd),
      .alloc_valid(alloc_valid),
      .alloc_slot(alloc_slot),
      .alloc_tmpl(alloc_tmpl),
      .alloc_len(alloc_len),
      .stream_fill_valid(stream_fill_valid),
      .stream_fill_slot(stream_fill_slot),
      .stream_fill_data(stream_fill_data),
      .slot_done(slot_done)
  );

  mz_tmpl_stream u_stream (
      .clk(clk),
      .rst(rst),
      .alloc_valid(alloc_valid),
      .alloc_slot(alloc_slot),
      .alloc_tmpl(alloc_tmpl),
      .alloc_len(alloc_len),
      .fill_valid(stream_fill_valid),
      .fill_slot(stream_fill_slot),
      .fill_data(stream_fill_data),
      .slot_done(slot_done),
      .row_rd_en(stream_rd_en),
      .row_rd_pick(stream_rd_pick),
      .row_rd_addr(stream_rd_addr),
      .row_rdata(row_rdata),
      .data_valid(tpl_rd.data_valid),
      .data_ready(tpl_rd.data_ready),
      .data_flush(tpl_rd.data_flush),
      .data(tpl_rd.data),
      .keep(tpl_rd.keep),
      .last(tpl_rd.last)
  );

  // Read the precompute's row in every free cycle while it is active, whether it
  // asks or not, and grant the request only with such a read. Its request settles
  // late in the cycle, so it must not reach the macro enables and the load's grant.
  // The reads stop seven cycles after the last request to save power.
  always_ff @(posedge clk) begin
    if (rst) begin
      gh_quiet <= '1;
    end else if (gh_tmpl.row_req) begin
      gh_quiet <= '0;
    end else if (gh_quiet != '1) begin
      gh_quiet <= gh_quiet + 1'b1;
    end
  end

  assign row_pre_en = (gh_quiet != '1);
  assign row_pre_addr = RowAddrW'({gh_tmpl.row_tmpl[DescAddrW-1:0], gh_tmpl.row_index});
  assign gh_tmpl.row_gnt = gh_tmpl.row_req && row_pre_gnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      gh_row_q <= 1'b0;
    end else begin
      gh_row_q <= gh_tmpl.row_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (gh_row_q) begin
      gh_tmpl.row_data <= row_rdata;
    end
  end

  // Announce each load with its patched blocks
  always_ff @(posedge clk) begin
    if (desc_load_req && desc_load_we && desc_load_gnt) begin
      load_blocks <= desc_load_blocks;
    end
  end

  assign gh_tmpl.load_valid = binding.valid;
  assign gh_tmpl.load_tmpl = load_tmpl;
  assign gh_tmpl.load_sid = load_sid;
  assign gh_tmpl.load_len = load_len;
  assign gh_tmpl.load_blocks = load_blocks;

  mz_tmpl_fix u_fix (
      .clk(clk),
      .rst(rst),
      .req_accept(prep.valid && prep.ready),
      .req_tls(prep.tls),
      .req_tmpl(prep.tmpl),
      .req_rec(prep.rec),
      .req_id(job_id_t'(prep.id)),
      .req_alt(prep.alt),
      .desc_rdata(desc_rdata),
      .early_value(early_value),
      .sum8_value(sum8_value),
      .load_desc(desc_load_wdata),
      .load_row_write(row_wr_req && row_wr_gnt),
      .load_row(row_wr_addr[RowSelW-1:0]),
      .load_row_data(row_wr_data),
      .load_desc_write(desc_load_req && desc_load_we && desc_load_gnt),
      .load_desc_addr(desc_load_addr),
      .gh_fix(gh_fix)
  );
endmodule
