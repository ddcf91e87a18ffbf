// Template bindings, template use and fires out

module mz_trig_use
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,
    input logic rst,

    // Template binding
    input logic bind_valid,
    input logic [TmplIdxW-1:0] bind_tmpl,
    input tmpl_info_t bind_info,
    output logic [CfgTemplates-1:0] tmpl_busy,

    // Binding read, data one cycle later
    input logic info_rd,
    input logic [TmplIdxW-1:0] info_tmpl,
    output tmpl_info_t info,
    output logic info_bound,

    // Use count changes
    input logic  hit_take,
    input trg_t  hit_trg,
    input tmpl_t hit_tmpl,
    input logic  report_valid,
    input trg_t  report_trg,
    input tmpl_t report_tmpl,
    input logic  arm_inc,
    input tmpl_t arm_tmpl,
    input logic  free_dec,
    input tmpl_t free_tmpl,

    // Fires out per trigger
    input trg_t query_trg,
    output logic [OutFires-1:0] query_match,
    output logic out_room
);
  localparam int unsigned InfoW = $bits(tmpl_info_t);
  localparam int unsigned FreeW = $clog2(OutFires + 1);

  logic [CfgTemplates-1:0] bound;
  logic [CfgTemplates-1:0][UseW-1:0] use_count;
  logic [CfgTemplates-1:0][UseW-1:0] use_next;
  logic [InfoW-1:0] info_raw;

  logic report_q;
  logic [OutFires-1:0] report_match;
  logic [CfgTemplates-1:0] report_hot;
  logic [CfgTemplates-1:0] hit_hot;
  logic [CfgTemplates-1:0] arm_hot;
  logic [CfgTemplates-1:0] free_hot;

  logic [OutFires-1:0] out_valid;
  trg_t [OutFires-1:0] out_trg;
  logic [OutFires-1:0] insert_onehot;
  logic [OutFires-1:0] remove_onehot;
  logic [FreeW-1:0] free_count;
  logic [FreeW-1:0] free_next;
  logic removed;

  // Bindings
  mz_ram_1r1w #(
      .Depth(CfgTemplates),
      .Width(InfoW)
  ) u_info (
      .clk(clk),
      .we(bind_valid),
      .waddr(bind_tmpl),
      .wdata(bind_info),
      .re(info_rd),
      .raddr(info_tmpl),
      .rdata(info_raw)
  );

  assign info = tmpl_info_t'(info_raw);

  always_ff @(posedge clk) begin
    if (rst) begin
      bound <= '0;
    end else if (bind_valid) begin
      bound[bind_tmpl] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (info_rd) begin
      info_bound <= bound[info_tmpl];
    end
  end

  // Register reports, which arrive late from the session unit
  always_ff @(posedge clk) begin
    if (rst) begin
      report_q <= 1'b0;
    end else begin
      report_q <= report_valid;
    end
  end

  // Decode the reported template as it is registered
  always_ff @(posedge clk) begin
    for (int t = 0; t < CfgTemplates; t++) begin
      report_hot[t] <= report_valid && report_tmpl == tmpl_t'(t);
    end
    if (rst) begin
      report_hot <= '0;
    end
  end

  // Give each group of eight entries its own copy of the reported trigger,
  // because one register cannot drive every compare within the clock
  for (genvar g = 0; g < OutFires; g += 8) begin : g_report
    (* keep *) trg_t report_trg_q;

    always_ff @(posedge clk) begin
      report_trg_q <= report_trg;
    end

    for (genvar e = g; e < g + 8 && e < OutFires; e++) begin : g_entry
      assign report_match[e] = out_valid[e] && (out_trg[e] == report_trg_q);
    end
  end

  // Count a hit taken a cycle late, which keeps the ready of the session
  // unit off the counters. The entry of its trigger keeps the template busy
  // until then.
  always_ff @(posedge clk) begin
    for (int t = 0; t < CfgTemplates; t++) begin
      hit_hot[t] <= hit_take && hit_tmpl == tmpl_t'(t);
    end
    if (rst) begin
      hit_hot <= '0;
    end
  end

  // Count an ARM and a freed entry a cycle late too. The template stays
  // busy until the freed entry is counted, and an ARM is counted before its
  // command completes, so a TMPL_LOAD dispatched after it sees the count.
  always_ff @(posedge clk) begin
    for (int t = 0; t < CfgTemplates; t++) begin
      arm_hot[t]  <= arm_inc && arm_tmpl == tmpl_t'(t);
      free_hot[t] <= free_dec && free_tmpl == tmpl_t'(t);
    end
    if (rst) begin
      arm_hot  <= '0;
      free_hot <= '0;
    end
  end

  // Count armed entries and fires not yet reported, with one signed step a
  // template so that a single adder follows the decoded registers
  always_comb begin
    for (int t = 0; t < CfgTemplates; t++) begin
      logic [2:0] step;
      step = 3'(hit_hot[t]) + 3'(arm_hot[t]) - 3'(report_hot[t]) - 3'(free_hot[t]);
      use_next[t] = use_count[t] + {{(UseW - 3) {step[2]}}, step};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      use_count <= '0;
    end else begin
      use_count <= use_next;
    end
  end

  always_comb begin
    for (int t = 0; t < CfgTemplates; t++) begin
      tmpl_busy[t] = use_count[t] != '0;
    end
  end

  // Lowest set bit, found in groups of eight to keep the chain short
  function automatic logic [OutFires-1:0] first_set(input logic [OutFires-1:0] vector);
    logic [OutFires-1:0] result;
    logic earlier_group;
    result = '0;
    earlier_group = 1'b0;
    for (int g = 0; g < OutFires; g += 8) begin
      logic earlier;
      logic group_any;
      earlier   = 1'b0;
      group_any = 1'b0;
      for (int e = g; e < g + 8 && e < OutFires; e++) begin
        result[e] = vector[e] && !earlier && !earlier_group;
        earlier   = earlier || vector[e];
        group_any = group_any || vector[e];
      end
      earlier_group = earlier_group || group_any;
    end
    return result;
  endfunction

  // Pick a free entry for a fire out and the entry a report returns
  always_comb begin
    insert_onehot = first_set(~out_valid);
    remove_onehot = first_set(report_match);
  end

  // Keep one entry spare for the hit already on the output. The free count
  // is a register, and it counts an entry freed by a report a cycle late.
  always_ff @(posedge clk) begin
    if (rst) begin
      free_count <= FreeW'(OutFires);
      out_room <= 1'b1;
      removed <= 1'b0;
    end else begin
      free_count <= free_next;
      out_room <= free_next >= FreeW'(2);
      removed <= report_q && remove_onehot != '0;
    end
  end

  assign free_next = free_count - FreeW'(hit_take) + FreeW'(removed);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= '0;
    end else begin
      for (int e = 0; e < OutFires; e++) begin
        if (report_q && remove_onehot[e]) begin
          out_valid[e] <= 1'b0;
        end
        if (hit_take && insert_onehot[e]) begin
          out_valid[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < OutFires; e++) begin
      if (hit_take && insert_onehot[e]) begin
        out_trg[e] <= hit_trg;
      end
    end
  end

  // Mark the fires out of one trigger
  always_comb begin
    for (int e = 0; e < OutFires; e++) begin
      query_match[e] = out_valid[e] && (out_trg[e] == query_trg);
    end
  end

endmodule
