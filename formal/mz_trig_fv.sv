// Trigger table proof harness

module mz_trig_fv
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,

    // Trigger under watch, fixed for the whole run
    input logic [2:0] watch_id,

    // Registers
    input logic kill_all,
    input logic [CfgSessions-1:0] kill_sess,
    input logic [15:0] timer_tick,

    // Ticks, on two instruments and a small price range
    input logic tick_valid,
    input logic tick_instr,
    input logic tick_side,
    input logic [2:0] tick_price,
    input logic tick_last,

    // Commands, on the same instruments and prices
    input logic cmd_valid,
    input logic [1:0] cmd_kind,
    input logic [2:0] cmd_trg,
    input logic [1:0] cmd_tmpl,
    input logic cmd_side,
    input logic [2:0] cmd_cond,
    input logic cmd_spec,
    input logic [1:0] cmd_fires,
    input logic cmd_instr,
    input logic [2:0] cmd_price,

    // Session table and template store
    input logic hit_ready,
    input logic done_ready,
    input logic install_valid,
    input sid_t install_sid,
    input gen_t install_gen,
    input logic install_active,
    input logic [1:0] install_burst,
    input logic [1:0] install_period,
    input logic bind_valid,
    input tmpl_t bind_tmpl,
    input sid_t bind_sid,
    input ctr_mask_t bind_ctr_mask,
    input logic [TmplLenW-1:0] bind_len,
    input logic rpt_valid,
    input trg_t rpt_trg
);
  localparam int unsigned CountW = 12;
  localparam int unsigned TrgIds = 1 << TrgW;
  localparam int unsigned PendDepth = 4;

  // Reset in the first cycle
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst);
    end
  end

  // Watched trigger stays the same
  trg_t watch;
  trg_t watch_q;

  assign watch = trg_t'(watch_id);

  always_ff @(posedge clk) begin
    watch_q <= watch;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watch == watch_q);
    end
  end

  mz_stat_if stat ();
  mz_cfg_if cfg ();
  mz_axis_if #(
      .DataW(TickDataW),
      .UserW(1)
  ) tick ();
  mz_cmd_if cmd ();
  mz_done_if done ();
  mz_hit_if hit ();
  mz_install_if install ();
  mz_gen_if gen ();
  mz_bind_if binding ();
  mz_fire_rpt_if fire_rpt ();

  logic init_done;

  mz_trig u_trig (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .stat(stat),
      .cfg(cfg),
      .tick(tick),
      .cmd(cmd),
      .done(done),
      .hit(hit),
      .install(install),
      .gen(gen),
      .binding(binding),
      .fire_rpt(fire_rpt)
  );

  logic  hit_take;
  tmpl_t rpt_tmpl;

  // Registers
  always_comb begin
    cfg.ready  = 1'b1;
    cfg.enable = 1'b1;
`ifdef MZ_FV_RACE
    cfg.kill_all   = 1'b0;
    cfg.kill_sess  = '0;
    cfg.timer_tick = '1;
`else
    cfg.kill_all   = kill_all;
    cfg.kill_sess  = kill_sess;
    cfg.timer_tick = timer_tick;
`endif
    cfg.tod_offset = '0;
    cfg.rto_init = '0;
    cfg.rto_min = '0;
    cfg.rto_max = '0;
    cfg.retry_limit = '0;
    cfg.delack = '0;
    cfg.keepalive_idle = '0;
    cfg.keepalive_intvl = '0;
    cfg.keepalive_probes = '0;
    cfg.persist = '0;
    cfg.fire_wait_limit = '0;
    cfg.handback_drain_limit = '0;
    cfg.ts_shift = '0;
  end

  // Ticks and commands are held until taken
  tick_beat0_t beat0;
  cmd_arm_w0_t arm_w0;
  cmd_arm_w1_t arm_w1;
  cmd_disarm_t disarm_w0;
  logic [1:0][AxiDataW-1:0] cmd_words;
  logic hold_tick;
  logic hold_cmd;
  logic [5:0] tick_q;
  logic [18:0] cmd_q;

  always_comb begin
    beat0 = '0;
    beat0.instr = InstrW'(tick_instr);
    beat0.side = side_e'(tick_side);
    beat0.price = PriceW'(signed'(tick_price));
    arm_w0 = '0;
    unique case (cmd_kind)
      2'd0: arm_w0.opcode = OP_ARM;
      2'd1: arm_w0.opcode = OP_DISARM;
      default: arm_w0.opcode = OP_MODIFY;
    endcase
    arm_w0.words = (cmd_kind == 2'd1) ? 8'd1 : 8'd2;
    arm_w0.trg = trg_t'(cmd_trg);
    arm_w0.tmpl = tmpl_t'(cmd_tmpl);
    arm_w0.side = side_e'(cmd_side);
    arm_w0.cond = cond_e'(cmd_cond);
    arm_w0.spec = spec_e'(cmd_spec);
    arm_w0.fires = FiresW'(cmd_fires);
    arm_w0.instr = InstrW'(cmd_instr);
    arm_w1 = '0;
    arm_w1.price = PriceW'(signed'(cmd_price));
    disarm_w0 = '0;
    disarm_w0.opcode = OP_DISARM;
    disarm_w0.words = 8'd1;
    disarm_w0.trg = trg_t'(cmd_trg);
    cmd_words[0] = (cmd_kind == 2'd1) ? AxiDataW'(disarm_w0) : AxiDataW'(arm_w0);
    cmd_words[1] = (cmd_kind == 2'd1) ? '0 : AxiDataW'(arm_w1);
  end

  always_comb begin
    tick.tvalid = tick_valid;
    tick.tdata = tick_last ? '0 : TickDataW'(beat0);
    tick.tkeep = '1;
    tick.tlast = tick_last;
    tick.tuser = '0;
    cmd.valid = cmd_valid;
    cmd.words = '0;
    cmd.words[0] = cmd_words[0];
    cmd.words[1] = cmd_words[1];
    cmd.nwords = 4'(arm_w0.words);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_tick <= 1'b0;
      hold_cmd  <= 1'b0;
    end else begin
      hold_tick <= tick.tvalid && !tick.tready;
      hold_cmd  <= cmd.valid && !cmd.ready;
    end
    tick_q <= {tick_instr, tick_side, tick_price, tick_last};
    cmd_q <= {
      cmd_kind, cmd_trg, cmd_tmpl, cmd_side, cmd_cond, cmd_spec, cmd_fires, cmd_instr, cmd_price
    };
  end

  always_comb begin
    if (hold_tick) begin
      assume (tick_valid && tick_q == {tick_instr, tick_side, tick_price, tick_last});
    end
    if (hold_cmd) begin
      assume (cmd_valid && cmd_q == {
        cmd_kind, cmd_trg, cmd_tmpl, cmd_side, cmd_cond, cmd_spec, cmd_fires, cmd_instr, cmd_price
      });
    end
    if (cmd_valid) begin
      assume (cmd_kind != 2'd3);
    end
  end

`ifdef MZ_FV_RACE
  // Race runs: the watched trigger alone on one instrument, side and price,
  // one ARM followed by one DISARM or MODIFY, one install and one binding
  // as the sweep ends, and a session table that never stalls
  logic race_setup_done;
  logic race_tick_beat;
  logic [1:0] race_cmds;

  always_ff @(posedge clk) begin
    if (rst) begin
      race_setup_done <= 1'b0;
      race_tick_beat <= 1'b0;
      race_cmds <= '0;
    end else begin
      race_setup_done <= race_setup_done || init_done;
      if (tick.tvalid && tick.tready) begin
        race_tick_beat <= !race_tick_beat;
      end
      if (cmd.valid && cmd.ready && race_cmds != 2'd3) begin
        race_cmds <= race_cmds + 2'd1;
      end
    end
  end

  always_comb begin
    assume (tick_price == '0 && cmd_price == '0);
    assume (!tick_instr && !cmd_instr && !tick_side && !cmd_side);
    assume (tick_last == race_tick_beat);
    assume (hit_ready && done_ready);
    if (rpt_valid) begin
      assume (rpt_trg == trg_t'(watch_id));
    end
    if (cmd_valid) begin
      assume (cmd_trg == watch_id && cmd_tmpl == 2'd0 && cmd_fires != 2'd0);
      assume (cmd_cond == 3'(COND_EQ) && cmd_spec);
      assume ((race_cmds == 2'd0) == (cmd_kind == 2'd0));
      assume (race_cmds < 2'd2);
    end
    assume (install_valid == (init_done && !race_setup_done && !rst));
    assume (bind_valid == install_valid);
    assume (install_sid == '0 && install_gen == gen_t'(1) && install_active);
    assume (install_burst == '0 && install_period == '0);
    assume (bind_tmpl == '0 && bind_sid == '0 && bind_ctr_mask == '0);
    assume (bind_len == TmplLenW'(1));
  end

`ifdef MZ_FV_RACE_SCRIPT
  // Reach runs only: the ARM is offered as soon as the binding is in, and the
  // second command as soon as the ARM has completed
  logic race_arm_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      race_arm_done <= 1'b0;
    end else if (done.valid && done.ready) begin
      race_arm_done <= 1'b1;
    end
  end

  always_comb begin
    assume (cmd_valid == (race_setup_done && (race_cmds == 2'd0 ||
                                              (race_cmds == 2'd1 && race_arm_done))));
  end
`endif
`endif

  // Session table, template store and installs
  cmd_install_w0_t install_head;

  always_comb begin
    install_head = '0;
    install_head.opcode = OP_SESS_INSTALL;
    install_head.words = 8'd8;
    install_head.sid = install_sid;
    install_head.rate_burst = 16'(install_burst);
    install_head.rate_period = 16'(install_period);
  end

  always_comb begin
    hit.ready = hit_ready;
    done.ready = done_ready;
    install.valid = install_valid;
    install.sid = install_sid;
    install.gen = install_gen;
    install.active = install_active;
    install.words = '0;
    install.words[0] = AxiDataW'(install_head);
    binding.valid = bind_valid;
    binding.tmpl = bind_tmpl;
    binding.sid = bind_sid;
    binding.ctr_mask = bind_ctr_mask;
    binding.len = bind_len;
    fire_rpt.valid = rpt_valid;
    fire_rpt.trg = rpt_trg;
    fire_rpt.tmpl = rpt_tmpl;
  end

  always_comb begin
    if (install_valid) begin
      assume (32'(install_sid) < CfgSessions);
    end
    if (bind_valid) begin
      assume (32'(bind_tmpl) < CfgTemplates && 32'(bind_sid) < CfgSessions);
      assume (bind_len >= TmplLenW'(1) && bind_len <= TmplLenW'(MaxTmplBytes));
    end
  end

  // Fires are reported only while reserved: count hits per trigger
  logic [CountW-1:0] unreported[CfgTriggers];
  tmpl_t last_tmpl[CfgTriggers];

  assign hit_take = hit.valid && hit.ready;
  assign rpt_tmpl = last_tmpl[rpt_trg[$clog2(CfgTriggers)-1:0]];

  always_ff @(posedge clk) begin
    for (int t = 0; t < CfgTriggers; t++) begin
      if (rst) begin
        unreported[t] <= '0;
      end else begin
        unreported[t] <= unreported[t] + CountW'(hit_take && hit.trg == trg_t'(t)) -
            CountW'(rpt_valid && rpt_trg == trg_t'(t));
      end
      if (hit_take && hit.trg == trg_t'(t)) begin
        last_tmpl[t] <= hit.tmpl;
      end
    end
  end

  always_comb begin
    if (rpt_valid) begin
      assume (32'(rpt_trg) < CfgTriggers);
      assume (unreported[rpt_trg[$clog2(CfgTriggers)-1:0]] != '0);
    end
  end

  // Commands in flight, completed in order
  typedef struct packed {
    opcode_e opcode;
    trg_t trg;
    logic [FiresW-1:0] fires;
  } pend_t;

  pend_t pend[PendDepth];
  logic [2:0] pend_count;
  logic cmd_take;
  logic done_take;
  pend_t cmd_pend;
  pend_t done_pend;

  assign cmd_take  = cmd.valid && cmd.ready;
  assign done_take = done.valid && done.ready;
  assign cmd_pend  = '{opcode: arm_w0.opcode, trg: arm_w0.trg, fires: arm_w0.fires};
  assign done_pend = pend[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_count <= '0;
    end else begin
      pend_count <= pend_count + 3'(cmd_take) - 3'(done_take);
      if (done_take) begin
        for (int i = 0; i < PendDepth - 1; i++) begin
          pend[i] <= pend[i+1];
        end
      end
      if (cmd_take) begin
        pend[2'(pend_count-3'(done_take))] <= cmd_pend;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assume (pend_count < 3'(PendDepth));
    end
  end

  a_done_for_command :
  assert property (@(posedge clk) rst || !done.valid ||
                   (pend_count != '0 && done.opcode == done_pend.opcode));

  // Fires granted to the watched trigger, counted when the command is taken
  // and given back when it fails
  logic [CountW-1:0] granted;
  logic [CountW-1:0] fired;
  logic watch_arm_take;
  logic watch_arm_fail;
  logic watch_hit;

  assign watch_arm_take = cmd_take && (arm_w0.opcode == OP_ARM || arm_w0.opcode == OP_MODIFY) &&
      arm_w0.trg == watch;
  assign watch_arm_fail = done_take && (done_pend.opcode == OP_ARM ||
                                        done_pend.opcode == OP_MODIFY) &&
      done_pend.trg == watch && done.status != ST_OK;
  assign watch_hit = hit_take && hit.trg == watch;

  always_ff @(posedge clk) begin
    if (rst) begin
      granted <= '0;
      fired   <= '0;
    end else begin
      granted <= granted + (watch_arm_take ? CountW'(arm_w0.fires) : '0) -
          (watch_arm_fail ? CountW'(done_pend.fires) : '0);
      fired <= fired + CountW'(watch_hit);
    end
  end

  a_fires_bound :
  assert property (@(posedge clk) rst || fired <= granted);

  // After a DISARM completes, only the fires it reported outstanding may
  // still come, until the trigger is armed again
  logic disarm_closed;
  logic [CountW-1:0] after_allowed;
  logic [CountW-1:0] after_fired;
  logic watch_disarm_done;

  assign watch_disarm_done = done_take && done_pend.opcode == OP_DISARM &&
      done_pend.trg == watch && done.status == ST_OK;

  always_ff @(posedge clk) begin
    if (rst) begin
      disarm_closed <= 1'b0;
      after_allowed <= '0;
      after_fired   <= '0;
    end else if (watch_arm_take) begin
      disarm_closed <= 1'b0;
    end else if (watch_disarm_done) begin
      disarm_closed <= 1'b1;
      after_allowed <= (done.detail[1:0] == 2'(DISARM_WON)) ? '0 : CountW'(done.detail[15:8]);
      after_fired   <= '0;
    end else if (disarm_closed && watch_hit) begin
      after_fired <= after_fired + 1'b1;
    end
  end

  a_disarm_clean :
  assert property (@(posedge clk) rst || after_fired <= after_allowed);

  a_disarm_won_quiet :
  assert property (@(posedge clk) rst || !(disarm_closed && after_allowed == '0 && watch_hit));

`ifdef MZ_FV_COVER
  // Reach of the bounded runs
  c_watch_hit :
  cover property (@(posedge clk) !rst && watch_hit);

  c_watch_two_hits :
  cover property (@(posedge clk) !rst && watch_hit && fired == CountW'(1));

  c_disarm_lost :
  cover property (@(posedge clk) !rst && watch_disarm_done && done.detail[1:0] == 2'(DISARM_LOST));

  c_disarm_after_hit :
  cover property (@(posedge clk) !rst && watch_disarm_done && fired != '0);

  c_modify_after_hit :
  cover property (@(posedge clk) !rst && done_take && done_pend.opcode == OP_MODIFY &&
                  done_pend.trg == watch && done.status == ST_OK && fired != '0);

  c_disarm_won_after_hit :
  cover property (@(posedge clk) !rst && watch_disarm_done && fired != '0 &&
                  done.detail[1:0] == 2'(DISARM_WON));
`endif
`ifdef MZ_FV_REACH_DISARM
  // Reach run: a DISARM of the watched trigger completes after its hit
  a_reach_disarm_after_hit :
  assert property (@(posedge clk) rst || !(watch_disarm_done && fired != '0));
`endif

`ifdef MZ_FV_REACH_LOST
  // Reach run: a DISARM of the watched trigger ends LOST
  a_reach_disarm_lost :
  assert property (@(posedge clk) rst || !(watch_disarm_done &&
                                           done.detail[1:0] == 2'(DISARM_LOST)));
`endif

`ifdef MZ_FV_REACH_WON
  // Reach run: a DISARM of the watched trigger ends WON after one of its hits
  a_reach_disarm_won :
  assert property (@(posedge clk) rst || !(watch_disarm_done && fired != '0 &&
                                           done.detail[1:0] == 2'(DISARM_WON)));
`endif

`ifdef MZ_FV_REACH_MODIFY
  // Reach run: a MODIFY of the watched trigger completes after its hit
  a_reach_modify_after_hit :
  assert property (@(posedge clk) rst || !(done_take && done_pend.opcode == OP_MODIFY &&
                                           done_pend.trg == watch && done.status == ST_OK &&
                                           fired != '0));
`endif
endmodule
