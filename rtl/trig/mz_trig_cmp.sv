// Candidate compare and reservation select

module mz_trig_cmp
  import mz_pkg::*;
  import mz_trig_pkg::*;
(
    input logic clk,

    // Compare stage: rows read last cycle and the registered beat 0
    input logic load,
    input logic [InstrW-1:0] tick_instr,
    input side_e tick_side,
    input logic signed [PriceW-1:0] tick_price,
    input entry_t [BankCands-1:0] rd_entry,
    input logic [BankCands-1:0] rd_valid,
    input entry_t [CfgCamEntries-1:0] cam_entry,
    input logic [CfgCamEntries-1:0] cam_valid,

    // Fires the tick ahead reserved on the same rows, not yet written back
    input logic [BankCands-1:0] ahead_reserved,

    // Select stage
    output logic [Cands-1:0] hit,
    output logic [Cands-1:0] last_fire,
    output logic [Cands-1:0][FiresW-1:0] fires_left,
    output hit_rec_t [Cands-1:0] rec,
    output entry_t [BankCands-1:0] bank_entry,
    output logic [Groups-1:0][GroupSize-1:0][GroupSize-1:0] beats
);
  entry_t [Cands-1:0] cand;
  logic [Cands-1:0] cand_valid;

  logic [Cands-1:0] base_q;
  logic [Cands-1:0] hi_lt_q;
  logic [Cands-1:0] hi_eq_q;
  logic [Cands-1:0] lo_lt_q;
  logic [Cands-1:0] lo_eq_q;
  cond_e [Cands-1:0] cond_q;
  logic [Cands-1:0] last_q;
  logic [Cands-1:0][FiresW-1:0] left_q;
  logic [Cands-1:0][FiresW-1:0] effective;

  // Gather candidates
  always_comb begin
    for (int i = 0; i < BankCands; i++) begin
      cand[i] = rd_entry[i];
      cand_valid[i] = rd_valid[i];
    end
    for (int c = 0; c < CfgCamEntries; c++) begin
      cand[BankCands+c] = cam_entry[c];
      cand_valid[BankCands+c] = cam_valid[c];
    end
  end

  // Take the tick ahead's reservations off the fire counts
  always_comb begin
    for (int i = 0; i < Cands; i++) begin
      effective[i] = cand[i].fires;
      if (i < BankCands && ahead_reserved[i%BankCands]) begin
        effective[i] = cand[i].fires - 1'b1;
      end
    end
  end

  // Compare instrument, side and price halves
  always_ff @(posedge clk) begin
    if (load) begin
      for (int i = 0; i < Cands; i++) begin
        base_q[i] <= cand_valid[i] && (cand[i].instr == tick_instr) && (cand[i].side == tick_side) &&
            (effective[i] != '0);
        hi_lt_q[i] <= $signed(tick_price[63:32]) < $signed(cand[i].price[63:32]);
        hi_eq_q[i] <= tick_price[63:32] == cand[i].price[63:32];
        lo_lt_q[i] <= tick_price[31:0] < cand[i].price[31:0];
        lo_eq_q[i] <= tick_price[31:0] == cand[i].price[31:0];
        cond_q[i] <= cand[i].cond;
        last_q[i] <= effective[i] == FiresW'(1);
        left_q[i] <= effective[i] - 1'b1;
        rec[i].trg <= cand[i].trg;
        rec[i].tmpl <= cand[i].tmpl;
        rec[i].sid <= cand[i].sid;
        rec[i].gen <= cand[i].gen;
        rec[i].spec <= cand[i].spec;
        rec[i].ctr_mask <= cand[i].ctr_mask;
        rec[i].len <= cand[i].len;
        rec[i].stamp <= cand[i].stamp;
        rec[i].last_fire <= 1'b0;
      end
      for (int i = 0; i < BankCands; i++) begin
        bank_entry[i] <= rd_entry[i];
      end
    end
  end

  // Order stamps inside each group, ties to the lower index
  always_ff @(posedge clk) begin
    if (load) begin
      for (int g = 0; g < Groups; g++) begin
        for (int a = 0; a < GroupSize; a++) begin
          for (int b = 0; b < GroupSize; b++) begin
            if (g * GroupSize + a < Cands && g * GroupSize + b < Cands && a != b) begin
              if (a < b) begin
                beats[g][a][b] <=
                    !stamp_before(cand[g*GroupSize+b].stamp, cand[g*GroupSize+a].stamp);
              end else begin
                beats[g][a][b] <=
                    stamp_before(cand[g*GroupSize+a].stamp, cand[g*GroupSize+b].stamp);
              end
            end else begin
              beats[g][a][b] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Resolve the condition and reserve one fire
  always_comb begin
    for (int i = 0; i < Cands; i++) begin
      logic less;
      logic equal;
      logic cond_ok;

      less  = hi_lt_q[i] || (hi_eq_q[i] && lo_lt_q[i]);
      equal = hi_eq_q[i] && lo_eq_q[i];
      unique case (cond_q[i])
        COND_ANY: cond_ok = 1'b1;
        COND_LE:  cond_ok = less || equal;
        COND_LT:  cond_ok = less;
        COND_GE:  cond_ok = !less;
        COND_GT:  cond_ok = !less && !equal;
        COND_EQ:  cond_ok = equal;
        default:  cond_ok = 1'b0;
      endcase

      hit[i] = base_q[i] && cond_ok;
      last_fire[i] = last_q[i];
      fires_left[i] = left_q[i];
    end
  end

endmodule
