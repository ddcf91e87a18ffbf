// IPv4 header and TCP checksums

module mz_rx_csum
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // Windows and the lanes of each inside the header or segment. The IP
    // window comes in both alignments, without and with an 802.1Q tag.
    input logic win_valid,
    input logic win_first,
    input logic win_last,
    input logic [1:0][MacDataW-1:0] ip_sum_win,
    input logic ip_sum_vlan,
    input logic [MacDataW/8-1:0] ip_sum_keep,
    input logic [MacDataW-1:0] tcp_sum_win,
    input logic [MacDataW/8-1:0] tcp_sum_keep,
    input logic [18:0] pseudo_sum,

    // Verdicts, three cycles after the last window
    output logic sum_valid,
    output logic ip_ok,
    output logic tcp_ok
);
  localparam int unsigned Pairs = MacDataW / 32;
  localparam int unsigned AccW = 18;

  // Big-endian 16-bit word of a window
  function automatic logic [15:0] word_of(input logic [MacDataW-1:0] win, input int unsigned index);
    return {win[index*16+:8], win[index*16+8+:8]};
  endfunction

  // Sum of the kept bytes of one pair of words. The kept lanes are a run
  // from lane 0, so the sum is one of five. The two that need an adder are
  // formed from the whole window and chosen afterwards, which keeps the lane
  // marks off the carry chain.
  function automatic logic [16:0] pair_sum(
      input logic [MacDataW-1:0] win, input logic [MacDataW/8-1:0] keep, input int unsigned pair);
    logic [15:0] first_word;
    logic [15:0] second_word;
    logic [16:0] whole;
    logic [16:0] three;
    first_word = word_of(win, 2 * pair);
    second_word = word_of(win, 2 * pair + 1);
    whole = 17'(first_word) + 17'(second_word);
    three = 17'(first_word) + 17'({second_word[15:8], 8'h00});
    if (keep[4*pair+3]) return whole;
    if (keep[4*pair+2]) return three;
    if (keep[4*pair+1]) return 17'(first_word);
    if (keep[4*pair]) return 17'({first_word[15:8], 8'h00});
    return '0;
  endfunction

  // Stage 1: pair sums
  logic p_valid;
  logic p_first;
  logic p_last;
  logic [16:0] ip_pair[Pairs];
  logic [16:0] tcp_pair[Pairs];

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
    for (int pair = 0; pair < Pairs; pair++) begin
      if (ip_sum_vlan) begin
        ip_pair[pair] <= pair_sum(ip_sum_win[1], ip_sum_keep, pair);
      end else begin
        ip_pair[pair] <= pair_sum(ip_sum_win[0], ip_sum_keep, pair);
      end
      tcp_pair[pair] <= pair_sum(tcp_sum_win, tcp_sum_keep, pair);
    end
  end

  // Stage 2: accumulate over the frame, one accumulator per pair. Each step
  // adds the carries above bit 15 back in (2^16 = 1 mod 0xffff), so an
  // accumulator stays 18 bits wide and is zero only for an all-zero sum.
  logic [AccW-1:0] ip_acc[Pairs];
  logic [AccW-1:0] tcp_acc[Pairs];
  logic acc_last;

  function automatic logic [AccW-1:0] accumulate(input logic [AccW-1:0] acc,
                                                 input logic [16:0] pair);
    return AccW'(acc[15:0]) + AccW'(acc[AccW-1:16]) + AccW'(pair);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      acc_last <= 1'b0;
    end else begin
      acc_last <= p_last;
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        ip_acc[pair] <= p_first ? AccW'(ip_pair[pair]) : accumulate(ip_acc[pair], ip_pair[pair]);
        tcp_acc[pair] <= p_first ? AccW'(tcp_pair[pair]) : accumulate(
            tcp_acc[pair], tcp_pair[pair]
        );
      end
    end
  end

  // Stage 3: fold once, with the pseudo-header
  logic [18:0] tcp_fold;
  logic [18:0] ip_fold;

  always_ff @(posedge clk) begin
    if (rst) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= acc_last;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_last) begin
      tcp_fold <= 19'(tcp_acc[0][15:0]) + 19'(tcp_acc[0][AccW-1:16]) + 19'(tcp_acc[1][15:0])
          + 19'(tcp_acc[1][AccW-1:16]) + 19'(pseudo_sum[15:0]) + 19'(pseudo_sum[18:16]);
      ip_fold <= 19'(ip_acc[0][15:0]) + 19'(ip_acc[0][AccW-1:16]) + 19'(ip_acc[1][15:0])
          + 19'(ip_acc[1][AccW-1:16]);
    end
  end

  // A correct sum folds to all ones, so the partial fold is a nonzero multiple of 0xffff
  always_comb begin
    tcp_ok = 1'b0;
    ip_ok  = 1'b0;
    for (int multiple = 1; multiple <= 4; multiple++) begin
      tcp_ok = tcp_ok || (tcp_fold == 19'(multiple * 16'hffff));
      ip_ok  = ip_ok || (ip_fold == 19'(multiple * 16'hffff));
    end
  end
endmodule
