// Host register block

module mz_host_regs
  import mz_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic accept_en,
    mz_axil_if.slv axil,
    mz_cfg_if.src cfg,
    mz_stat_if.dst stat_in,
    input logic units_ready,
    input logic cmd_error,
    input logic events_pending,
    input logic cmdq_empty,
    input logic [15:0] cmdq_space,
    input logic [StampW-1:0] stamp_next,
    output logic irq
);
  localparam int unsigned IrqBits = 4;
  localparam int unsigned WordIndexW = AxilAddrW - 2;

  // Reset values of the timer and protocol registers
  localparam logic [15:0] TimerTickReset = 16'd575;
  localparam logic [31:0] RtoInitReset = 32'd1_000_000;
  localparam logic [31:0] RtoMinReset = 32'd200_000;
  localparam logic [31:0] RtoMaxReset = 32'd60_000_000;
  localparam logic [7:0] RetryLimitReset = 8'd8;
  localparam logic [15:0] DelackReset = 16'd40_000;
  localparam logic [31:0] KeepaliveIdleReset = 32'd0;
  localparam logic [31:0] KeepaliveIntvlReset = 32'd1_000_000;
  localparam logic [7:0] KeepaliveProbesReset = 8'd5;
  localparam logic [31:0] PersistReset = 32'd200_000;
  localparam logic [15:0] FireWaitLimitReset = 16'd2000;
  localparam logic [31:0] HandbackDrainLimitReset = 32'd100_000;
  localparam logic [31:0] TsShiftReset = 32'd20;

  localparam logic [31:0] ConfigValue = {
    16'(CfgTriggers / 8), 8'(CfgTemplates / 8), 8'(CfgSessions)
  };

  typedef logic [WordIndexW-1:0] word_index_t;

  function automatic word_index_t index_of(input logic [AxilAddrW-1:0] addr);
    return word_index_t'(addr >> 2);
  endfunction

  function automatic logic [31:0] apply_strobes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobes);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobes[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // Register storage
  logic ctrl_enable;
  logic ctrl_kill_all;
  logic [63:0] kill_mask;
  logic [31:0] tod_offset;
  logic [15:0] timer_tick;
  logic [31:0] rto_init;
  logic [31:0] rto_min;
  logic [31:0] rto_max;
  logic [7:0] retry_limit;
  logic [15:0] delack;
  logic [31:0] keepalive_idle;
  logic [31:0] keepalive_intvl;
  logic [7:0] keepalive_probes;
  logic [31:0] persist;
  logic [15:0] fire_wait_limit;
  logic [31:0] handback_drain_limit;
  logic [31:0] ts_shift;
  logic [IrqBits-1:0] irq_sticky;
  logic [IrqBits-1:0] irq_enable;
  logic [StatCount-1:0][31:0] stat_count;

  // Write channel
  logic write_fire;
  word_index_t write_index;
  logic [31:0] write_data;
  logic [3:0] write_strobes;

  assign axil.awready = accept_en && axil.awvalid && axil.wvalid && !axil.bvalid;
  assign axil.wready = axil.awready;
  assign write_fire = axil.awready;
  assign write_index = index_of(axil.awaddr);
  assign write_data = axil.wdata;
  assign write_strobes = axil.wstrb;

  always_ff @(posedge clk) begin
    if (rst) begin
      axil.bvalid <= 1'b0;
    end else if (write_fire) begin
      axil.bvalid <= 1'b1;
    end else if (axil.bready) begin
      axil.bvalid <= 1'b0;
    end
  end

  assign axil.bresp = 2'b00;

  // Register each accepted write and apply it a cycle later, so that the
  // address decode of the port stays off the reset and enable logic of the
  // registers. The next write can only be accepted after the response.
  logic apply_valid;
  word_index_t apply_index;
  logic [31:0] apply_data;
  logic [3:0] apply_enables;

  always_ff @(posedge clk) begin
    if (rst) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= write_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      apply_index <= write_index;
      apply_data <= write_data;
      apply_enables <= write_strobes;
    end
  end

  // Interrupt causes
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic [IrqBits-1:0] irq_status;

  always_comb begin
    irq_set = '0;
    irq_set[IrqCmdError] = cmd_error;
    irq_set[IrqDdrError] = stat_in.ddr_error;
    irq_set[IrqRxDrop] = stat_in.rx_drop;
    irq_clear = '0;
    if (apply_valid && apply_index == index_of(REG_IRQ_STATUS)) begin
      irq_clear = apply_data[IrqBits-1:0] & {IrqBits{apply_enables[0]}};
    end
    irq_status = irq_sticky;
    irq_status[IrqEvent] = events_pending;
  end

  // Register writes
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_enable <= 1'b0;
      ctrl_kill_all <= 1'b0;
      kill_mask <= '0;
      tod_offset <= '0;
      timer_tick <= TimerTickReset;
      rto_init <= RtoInitReset;
      rto_min <= RtoMinReset;
      rto_max <= RtoMaxReset;
      retry_limit <= RetryLimitReset;
      delack <= DelackReset;
      keepalive_idle <= KeepaliveIdleReset;
      keepalive_intvl <= KeepaliveIntvlReset;
      keepalive_probes <= KeepaliveProbesReset;
      persist <= PersistReset;
      fire_wait_limit <= FireWaitLimitReset;
      handback_drain_limit <= HandbackDrainLimitReset;
      ts_shift <= TsShiftReset;
      irq_enable <= '0;
      irq_sticky <= '0;
    end else begin
      if (apply_valid) begin
        unique case (apply_index)
          index_of(
              REG_CTRL
          ): begin
            if (apply_enables[0]) begin
              ctrl_enable   <= apply_data[CtrlEnable];
              ctrl_kill_all <= apply_data[CtrlKillAll];
            end
          end
          index_of(
              REG_KILL_LO
          ):
          kill_mask[31:0] <= apply_strobes(kill_mask[31:0], apply_data, apply_enables);
          index_of(
              REG_KILL_HI
          ):
          kill_mask[63:32] <= apply_strobes(kill_mask[63:32], apply_data, apply_enables);
          index_of(
              REG_TOD_OFFSET
          ):
          tod_offset <= apply_strobes(tod_offset, apply_data, apply_enables);
          index_of(
              REG_TIMER_TICK
          ):
          timer_tick <= 16'(apply_strobes(32'(timer_tick), apply_data, apply_enables));
          index_of(REG_RTO_INIT): rto_init <= apply_strobes(rto_init, apply_data, apply_enables);
          index_of(REG_RTO_MIN): rto_min <= apply_strobes(rto_min, apply_data, apply_enables);
          index_of(REG_RTO_MAX): rto_max <= apply_strobes(rto_max, apply_data, apply_enables);
          index_of(
              REG_RETRY_LIMIT
          ): begin
            if (apply_enables[0]) begin
              retry_limit <= apply_data[7:0];
            end
          end
          index_of(
              REG_DELACK
          ):
          delack <= 16'(apply_strobes(32'(delack), apply_data, apply_enables));
          index_of(
              REG_KEEPALIVE_IDLE
          ):
          keepalive_idle <= apply_strobes(keepalive_idle, apply_data, apply_enables);
          index_of(
              REG_KEEPALIVE_INTVL
          ):
          keepalive_intvl <= apply_strobes(keepalive_intvl, apply_data, apply_enables);
          index_of(
              REG_KEEPALIVE_PROBES
          ): begin
            if (apply_enables[0]) begin
              keepalive_probes <= apply_data[7:0];
            end
          end
          index_of(REG_PERSIST): persist <= apply_strobes(persist, apply_data, apply_enables);
          index_of(
              REG_FIRE_WAIT_LIMIT
          ):
          fire_wait_limit <= 16'(apply_strobes(32'(fire_wait_limit), apply_data, apply_enables));
          index_of(
              REG_HANDBACK_DRAIN_LIMIT
          ):
          handback_drain_limit <= apply_strobes(handback_drain_limit, apply_data, apply_enables);
          index_of(REG_TS_SHIFT): ts_shift <= apply_strobes(ts_shift, apply_data, apply_enables);
          index_of(
              REG_IRQ_ENABLE
          ): begin
            if (apply_enables[0]) begin
              irq_enable <= apply_data[IrqBits-1:0];
            end
          end
          default: ;
        endcase
      end

      // Set wins over a clear in the same cycle, so no cause is lost
      irq_sticky <= (irq_sticky & ~irq_clear) | irq_set;
      irq_sticky[IrqEvent] <= 1'b0;
    end
  end

  // Statistics counters. The increments are registered first because they
  // arrive as an OR of pulses from every unit.
  logic [StatCount-1:0] stat_inc;

  always_ff @(posedge clk) begin
    if (rst) begin
      stat_inc <= '0;
    end else begin
      stat_inc <= stat_in.inc;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stat_count <= '0;
    end else begin
      for (int i = 0; i < StatCount; i++) begin
        if (stat_inc[i]) begin
          stat_count[i] <= stat_count[i] + 32'd1;
        end
      end
    end
  end

  // Read channel: address in one cycle, data in the next
  logic read_pending;
  word_index_t read_index;
  logic [31:0] read_value;
  logic [31:0] status_value;
  logic stat_hit;
  logic [$clog2(StatCount)-1:0] stat_index;

  assign axil.arready = accept_en && !read_pending && !axil.rvalid;

  always_comb begin
    status_value = '0;
    status_value[StatusReady] = units_ready;
    status_value[StatusCmdqEmpty] = cmdq_empty;
  end

  assign stat_hit = (read_index >= index_of(
      REG_STAT_BASE
  )) && (read_index < index_of(
      REG_STAT_BASE
  ) + word_index_t'(StatCount));
  assign stat_index = ($clog2(StatCount))'(read_index - index_of(REG_STAT_BASE));

  always_comb begin
    read_value = '0;
    if (stat_hit) begin
      read_value = stat_count[stat_index];
    end else begin
      unique case (read_index)
        index_of(REG_ID): read_value = MzIdValue;
        index_of(REG_CONFIG): read_value = ConfigValue;
        index_of(
            REG_CTRL
        ): begin
          read_value[CtrlEnable]  = ctrl_enable;
          read_value[CtrlKillAll] = ctrl_kill_all;
        end
        index_of(REG_STATUS): read_value = status_value;
        index_of(REG_KILL_LO): read_value = kill_mask[31:0];
        index_of(REG_KILL_HI): read_value = kill_mask[63:32];
        index_of(REG_TOD_OFFSET): read_value = tod_offset;
        index_of(REG_TIMER_TICK): read_value = 32'(timer_tick);
        index_of(REG_RTO_INIT): read_value = rto_init;
        index_of(REG_RTO_MIN): read_value = rto_min;
        index_of(REG_RTO_MAX): read_value = rto_max;
        index_of(REG_RETRY_LIMIT): read_value = 32'(retry_limit);
        index_of(REG_DELACK): read_value = 32'(delack);
        index_of(REG_KEEPALIVE_IDLE): read_value = keepalive_idle;
        index_of(REG_KEEPALIVE_INTVL): read_value = keepalive_intvl;
        index_of(REG_KEEPALIVE_PROBES): read_value = 32'(keepalive_probes);
        index_of(REG_PERSIST): read_value = persist;
        index_of(REG_FIRE_WAIT_LIMIT): read_value = 32'(fire_wait_limit);
        index_of(REG_HANDBACK_DRAIN_LIMIT): read_value = handback_drain_limit;
        index_of(REG_TS_SHIFT): read_value = ts_shift;
        index_of(REG_IRQ_STATUS): read_value = 32'(irq_status);
        index_of(REG_IRQ_ENABLE): read_value = 32'(irq_enable);
        index_of(REG_CMDQ_SPACE): read_value = 32'(cmdq_space);
        index_of(REG_STAMP_NEXT): read_value = 32'(stamp_next);
        default: read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_pending <= 1'b0;
      axil.rvalid  <= 1'b0;
    end else begin
      if (axil.arvalid && axil.arready) begin
        read_pending <= 1'b1;
      end else if (read_pending) begin
        read_pending <= 1'b0;
      end
      if (read_pending) begin
        axil.rvalid <= 1'b1;
      end else if (axil.rready) begin
        axil.rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.arvalid && axil.arready) begin
      read_index <= index_of(axil.araddr);
    end
    if (read_pending) begin
      axil.rdata <= read_value;
    end
  end

  assign axil.rresp = 2'b00;

  // Register outputs to the units
  always_comb begin
    cfg.ready = units_ready;
    cfg.enable = ctrl_enable;
    cfg.kill_all = ctrl_kill_all;
    cfg.kill_sess = kill_mask[CfgSessions-1:0];
    cfg.tod_offset = tod_offset;
    cfg.timer_tick = timer_tick;
    cfg.rto_init = rto_init;
    cfg.rto_min = rto_min;
    cfg.rto_max = rto_max;
    cfg.retry_limit = retry_limit;
    cfg.delack = delack;
    cfg.keepalive_idle = keepalive_idle;
    cfg.keepalive_intvl = keepalive_intvl;
    cfg.keepalive_probes = keepalive_probes;
    cfg.persist = persist;
    cfg.fire_wait_limit = fire_wait_limit;
    cfg.handback_drain_limit = handback_drain_limit;
    cfg.ts_shift = ts_shift;
  end

  // Interrupt line
  always_ff @(posedge clk) begin
    if (rst) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end
endmodule
