// Four-tuple session CAM

module mz_rx_cam
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // Installs and handbacks
    mz_install_if.dst install,

    // Lookup, result two cycles after the key
    input logic key_valid,
    input tuple_t key,
    output logic hit,
    output sid_t hit_sid,
    // Sessions installed or handed back since the last key
    output logic [CfgSessions-1:0] touched
);
  localparam int unsigned SessIdxW = (CfgSessions > 1) ? $clog2(CfgSessions) : 1;

  // Only the tuple of the install words is kept here
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_install_w2_t install_w2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SessIdxW-1:0] install_idx;

  assign install_w2  = cmd_install_w2_t'(install.words[2]);
  assign install_idx = SessIdxW'(install.sid);

  // Entries
  logic   [CfgSessions-1:0] entry_valid;
  tuple_t [CfgSessions-1:0] entry_key;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
    end else if (install.valid) begin
      entry_valid[install_idx] <= install.active;
    end
  end

  always_ff @(posedge clk) begin
    if (install.valid && install.active) begin
      entry_key[install_idx] <= '{
          local_ip: install_w2.src_ip,
          peer_ip: install_w2.dst_ip,
          local_port: install_w2.src_port,
          peer_port: install_w2.dst_port
      };
    end
  end

  // Track table changes during a lookup
  always_ff @(posedge clk) begin
    if (rst) begin
      touched <= '0;
    end else begin
      for (int s = 0; s < CfgSessions; s++) begin
        if (install.valid && install_idx == SessIdxW'(s)) begin
          touched[s] <= 1'b1;
        end else if (key_valid) begin
          touched[s] <= 1'b0;
        end
      end
    end
  end

  // Compare every entry, then encode
  logic [CfgSessions-1:0] match;

  always_ff @(posedge clk) begin
    for (int s = 0; s < CfgSessions; s++) begin
      match[s] <= entry_valid[s] && (entry_key[s] == key);
    end
  end

  logic [SessIdxW-1:0] match_idx;

  always_comb begin
    match_idx = '0;
    for (int s = CfgSessions - 1; s >= 0; s--) begin
      if (match[s]) begin
        match_idx = SessIdxW'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hit <= 1'b0;
      hit_sid <= '0;
    end else begin
      hit <= |match;
      hit_sid <= sid_t'(match_idx);
    end
  end
endmodule
