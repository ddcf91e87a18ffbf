// IPv4 header and TCP checksums

module mz_rx_csum
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // Masked windows, one per beat of the frame
    input logic win_valid,
    input logic win_first,
    input logic win_last,
    input logic [MacDataW-1:0] ip_sum_win,
    input logic [MacDataW-1:0] tcp_sum_win,
    input logic [18:0] pseudo_sum,

    // Verdicts, three cycles after the last window
    output logic sum_valid,
    output logic ip_ok,
    output logic tcp_ok
);
  localparam int unsigned AccW = 32;
  // The masked IP windows hold at most 32 header words
  localparam int unsigned IpAccW = 21;

  // Big-endian 16-bit word of a window
  function automatic logic [15:0] word_of(input logic [MacDataW-1:0] win, input int unsigned index);
    return {win[index*16+:8], win[index*16+8+:8]};
  endfunction

  // Stage 1: pair sums
  logic p_valid;
  logic p_first;
  logic p_last;
  logic [16:0] ip_pair[2];
  logic [16:0] tcp_pair[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      p_valid <= 1'b0;
      p_last  <= 1'b0;
    end else begin
      p_valid <= win_valid;
      p_last  <= win_valid && win_last;
    end
  end

  always_ff @(posedge clk) begin
    p_first <= win_first;
    for (int pair = 0; pair < 2; pair++) begin
      ip_pair[pair] <= 17'(word_of(ip_sum_win, 2 * pair)) + 17'(word_of(ip_sum_win, 2 * pair + 1));
      tcp_pair[pair] <= 17'(word_of(
          tcp_sum_win, 2 * pair
      )) + 17'(word_of(
          tcp_sum_win, 2 * pair + 1
      ));
    end
  end

  // Stage 2: accumulate over the frame, each TCP pair on its own to keep
  // every adder to two operands
  logic [AccW-1:0] tcp_acc[2];
  logic [IpAccW-1:0] ip_acc;
  logic acc_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      acc_last <= 1'b0;
    end else begin
      acc_last <= p_last;
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      for (int pair = 0; pair < 2; pair++) begin
        tcp_acc[pair] <= (p_first ? '0 : tcp_acc[pair]) + AccW'(tcp_pair[pair]);
      end
      ip_acc <= (p_first ? '0 : ip_acc) + IpAccW'(ip_pair[0]) + IpAccW'(ip_pair[1]);
    end
  end

  // Stage 3: fold once, with the pseudo-header
  logic [18:0] tcp_fold;
  logic [16:0] ip_fold;

  always_ff @(posedge clk) begin
    if (rst) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= acc_last;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_last) begin
      tcp_fold <= 19'(tcp_acc[0][15:0]) + 19'(tcp_acc[0][31:16]) + 19'(tcp_acc[1][15:0])
          + 19'(tcp_acc[1][31:16]) + 19'(pseudo_sum[15:0]) + 19'(pseudo_sum[18:16]);
      ip_fold <= 17'(ip_acc[15:0]) + 17'(ip_acc[IpAccW-1:16]);
    end
  end

  // A correct sum folds to all ones, so the partial fold is a nonzero multiple of 0xffff
  always_comb begin
    tcp_ok = 1'b0;
    for (int multiple = 1; multiple <= 5; multiple++) begin
      tcp_ok = tcp_ok || (tcp_fold == 19'(multiple * 16'hffff));
    end
  end
  assign ip_ok = (ip_fold == 17'h0ffff) || (ip_fold == 17'h1fffe);
endmodule
