// AES unit

module mz_aes
  import mz_pkg::*;
  import mz_aes_pkg::*;
#(
    localparam int unsigned SessW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1
) (
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,

    mz_aes_key_if.dst key,
    mz_install_if.dst install,
    mz_rec_if.dst rec,
    mz_ks_rd_if.src ks_fire,
    mz_ks_rd_if.src ks_pre,
    mz_ks_job_if.dst ks_job,
    mz_gh_tmpl_if.aes tmpl
);
  logic [CfgSessions-1:0] sess_active;
  logic [CfgSessions-1:0] sess_aes256;
  gen_t [CfgSessions-1:0] sess_gen;

  logic sess_set;
  logic [SessW-1:0] sess_sid;
  gen_t sess_set_gen;
  logic sess_set_aes256;
  block_t sess_base;
  logic drop;

  logic hash_valid;
  logic hash_ready;
  blk_tag_t hash_tag;
  block_t hash_block;
  logic hash_done;
  block_t hash_result;

  logic start_valid;
  logic start_ready;
  logic [SessW-1:0] start_sid;
  rec_t start_rec;

  logic rb_valid;
  logic rb_ready;
  sid_t rb_sid;
  logic rb_slot;
  rec_t rb_rec;
  ks_block_t rb_first;
  ks_block_t rb_last;

  logic wr_valid;
  blk_tag_t wr_tag;
  block_t wr_data;
  rec_t wr_rec;

  logic pipe_valid;
  block_t pipe_state;
  blk_tag_t pipe_tag;
  logic out_valid;
  block_t out_state;
  blk_tag_t out_tag;

  logic [Rounds:1] rk_re;
  logic [Rounds:1][SessW-1:0] rk_raddr;
  block_t [Rounds:1] rk_rdata;

  // No RAM needs a sweep, so the unit is ready a cycle after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  assign stat.inc = '0;
  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop = 1'b0;

  // Session state: set at install, cleared at handback
  assign drop = install.valid && !install.active;

  always_ff @(posedge clk) begin
    if (rst) begin
      sess_active <= '0;
    end else begin
      if (sess_set) begin
        sess_active[sess_sid] <= 1'b1;
      end
      if (drop) begin
        sess_active[SessW'(install.sid)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sess_aes256 <= '0;
      sess_gen <= '0;
    end else if (sess_set) begin
      sess_aes256[sess_sid] <= sess_set_aes256;
      sess_gen[sess_sid] <= sess_set_gen;
    end
  end

  mz_aes_keyexp u_keyexp (
      .clk(clk),
      .rst(rst),
      .key(key),
      .sess_set(sess_set),
      .sess_sid(sess_sid),
      .sess_gen(sess_set_gen),
      .sess_aes256(sess_set_aes256),
      .sess_base(sess_base),
      .hash_valid(hash_valid),
      .hash_ready(hash_ready),
      .hash_tag(hash_tag),
      .hash_block(hash_block),
      .hash_done(hash_done),
      .hash_result(hash_result),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_sid(start_sid),
      .start_rec(start_rec),
      .rk_re(rk_re),
      .rk_raddr(rk_raddr),
      .rk_rdata(rk_rdata)
  );

  mz_aes_sched u_sched (
      .clk(clk),
      .rst(rst),
      .sess_aes256(sess_aes256),
      .sess_gen(sess_gen),
      .base_we(sess_set),
      .base_wsid(sess_sid),
      .base_wdata(sess_base),
      .hash_valid(hash_valid),
      .hash_ready(hash_ready),
      .hash_tag(hash_tag),
      .hash_block(hash_block),
      .hash_done(hash_done),
      .hash_result(hash_result),
      .rb_valid(rb_valid),
      .rb_ready(rb_ready),
      .rb_sid(rb_sid),
      .rb_slot(rb_slot),
      .rb_rec(rb_rec),
      .rb_first(rb_first),
      .rb_last(rb_last),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_data(wr_data),
      .wr_rec(wr_rec),
      .job(ks_job),
      .pipe_valid(pipe_valid),
      .pipe_state(pipe_state),
      .pipe_tag(pipe_tag),
      .out_valid(out_valid),
      .out_state(out_state),
      .out_tag(out_tag)
  );

  mz_aes_pipe u_pipe (
      .clk(clk),
      .rst(rst),
      .in_valid(pipe_valid),
      .in_state(pipe_state),
      .in_tag(pipe_tag),
      .rk_re(rk_re),
      .rk_raddr(rk_raddr),
      .rk_rdata(rk_rdata),
      .out_valid(out_valid),
      .out_state(out_state),
      .out_tag(out_tag)
  );

  mz_aes_ksbuf u_ksbuf (
      .clk(clk),
      .rst(rst),
      .sess_active(sess_active),
      .sess_gen(sess_gen),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_sid(start_sid),
      .start_rec(start_rec),
      .drop(drop),
      .drop_sid(SessW'(install.sid)),
      .load(tmpl.load_valid),
      .load_sid(SessW'(tmpl.load_sid)),
      .load_len(tmpl.load_len),
      .rec(rec),
      .rb_valid(rb_valid),
      .rb_ready(rb_ready),
      .rb_sid(rb_sid),
      .rb_slot(rb_slot),
      .rb_rec(rb_rec),
      .rb_first(rb_first),
      .rb_last(rb_last),
      .wr_valid(wr_valid),
      .wr_tag(wr_tag),
      .wr_data(wr_data),
      .wr_rec(wr_rec),
      .ks_fire(ks_fire),
      .ks_pre(ks_pre)
  );
endmodule
