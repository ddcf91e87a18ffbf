// TCP option walker

// The option list is walked eight bytes a cycle. For every byte of a window
// the place of the next option is known from that byte alone, so three
// pointer-doubling steps give, for each possible entry point, the options
// started in the window and the exit point. Only the choice of the entry
// point is carried from window to window.
module mz_rx_opt
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,

    // TCP windows from offset 8 on
    input logic opt_valid,
    input logic [OptWinW-1:0] opt_index,
    input logic [MacDataW-1:0] opt_win,
    input logic [5:0] tcp_hdr_len,
    input logic frame_end,

    // Timestamp option of the frame, three cycles after its last window
    output logic ts_valid,
    output logic ts_found,
    output logic [31:0] ts_val,
    output logic [31:0] ts_ecr
);
  localparam int unsigned Lanes = MacDataW / 8;
  localparam int unsigned FirstOptWin = 2;
  localparam int unsigned LastOptWin = 7;
  localparam int unsigned BufBytes = (LastOptWin - FirstOptWin + 1) * Lanes;
  localparam logic [7:0] KindEnd = 8'd0;
  localparam logic [7:0] KindNop = 8'd1;
  localparam logic [7:0] KindTs = 8'd8;
  localparam logic [7:0] TsLen = 8'd10;
  localparam logic [7:0] MaxOptLen = 8'd40;

  typedef enum logic [1:0] {
    LINK_END,
    LINK_POS,
    LINK_LEN_NEXT
  } link_e;

  // Where the option after a byte starts, relative to the window
  typedef struct packed {
    link_e kind;
    logic [5:0] pos;
    logic ts_cand;
  } link_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_DONE,
    WALK_AT,
    WALK_LEN_NEXT
  } walk_e;

  // Decode each byte of the window
  localparam int unsigned LinkW = $bits(link_t);

  link_t [Lanes-1:0] link0;
  logic [Lanes-1:0][Lanes-1:0] target0;
  logic [Lanes-1:0] ts_here0;
  logic opt_window;

  assign opt_window = (opt_index >= OptWinW'(FirstOptWin)) && (opt_index <= OptWinW'(LastOptWin));

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [6:0] offset;
      logic [7:0] kind;
      logic [7:0] len;
      logic in_list;

      offset = {opt_index[3:0], 3'(lane)};
      kind = opt_win[lane*8+:8];
      len = (lane < Lanes - 1) ? opt_win[(lane+1)*8+:8] : 8'd0;
      in_list = opt_window && (offset >= 7'd20) && (offset < 7'(tcp_hdr_len));

      link0[lane] = '{kind: LINK_END, pos: '0, ts_cand: 1'b0};
      ts_here0[lane] = 1'b0;
      if (in_list && kind != KindEnd) begin
        if (kind == KindNop) begin
          link0[lane] = '{kind: LINK_POS, pos: 6'(lane + 1), ts_cand: 1'b0};
        end else if (lane == Lanes - 1) begin
          link0[lane] = '{kind: LINK_LEN_NEXT, pos: '0, ts_cand: (kind == KindTs)};
        end else if (len >= 8'd2 && len <= MaxOptLen) begin
          link0[lane] = '{kind: LINK_POS, pos: 6'(lane) + len[5:0], ts_cand: 1'b0};
          ts_here0[lane] = (kind == KindTs) && (len == TsLen);
        end
      end
    end
  end

  // Mark the lane that each link inside the window leads to
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      target0[lane] = '0;
      if (link0[lane].kind == LINK_POS && link0[lane].pos < 6'(Lanes)) begin
        target0[lane] = Lanes'(1) << link0[lane].pos[2:0];
      end
    end
  end

  // Stage 1: decoded window
  logic s1_valid;
  logic s1_end;
  logic [OptWinW-1:0] s1_index;
  link_t [Lanes-1:0] s1_link;
  logic [Lanes-1:0][Lanes-1:0] s1_target;
  logic [Lanes-1:0] s1_ts_here;
  logic [7:0] s1_first_byte;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
      s1_end   <= 1'b0;
    end else begin
      s1_valid <= opt_valid && opt_window;
      s1_end   <= frame_end;
    end
  end

  always_ff @(posedge clk) begin
    s1_index <= opt_index;
    s1_link <= link0;
    s1_target <= target0;
    s1_ts_here <= ts_here0;
    s1_first_byte <= opt_win[7:0];
  end

  // Double the links three times to cover eight steps. A link inside the
  // window selects its next link by a one-hot lane mark, which takes an
  // AND-OR level where a lane number would need a decoder at every step.
  logic [Lanes-1:0][Lanes-1:0] reach[4];
  link_t [Lanes-1:0] hop[4];
  logic [Lanes-1:0][Lanes-1:0] target[4];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      reach[0][lane]  = Lanes'(1) << lane;
      hop[0][lane]    = s1_link[lane];
      target[0][lane] = s1_target[lane];
    end
    for (int level = 0; level < 3; level++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [Lanes-1:0] via_reach;
        logic [LinkW-1:0] via_hop;
        logic [Lanes-1:0] via_target;
        via_reach  = '0;
        via_hop    = '0;
        via_target = '0;
        for (int next = 0; next < Lanes; next++) begin
          via_reach = via_reach | (reach[level][next] & {Lanes{target[level][lane][next]}});
          via_hop = via_hop | (LinkW'(hop[level][next]) & {LinkW{target[level][lane][next]}});
          via_target = via_target | (target[level][next] & {Lanes{target[level][lane][next]}});
        end
        reach[level+1][lane] = reach[level][lane] | via_reach;
        hop[level+1][lane] = (target[level][lane] != '0) ? link_t'(via_hop) : hop[level][lane];
        target[level+1][lane] = via_target;
      end
    end
  end

  // Stage 2: starts and exit for every entry point
  logic s2_valid;
  logic s2_end;
  logic [OptWinW-1:0] s2_index;
  logic [Lanes-1:0][Lanes-1:0] s2_reach;
  link_t [Lanes-1:0] s2_exit;
  logic [Lanes-1:0] s2_ts_here;
  logic [7:0] s2_first_byte;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
      s2_end   <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_end   <= s1_end;
    end
  end

  always_ff @(posedge clk) begin
    s2_index <= s1_index;
    s2_reach <= reach[3];
    s2_exit <= hop[3];
    s2_ts_here <= s1_ts_here;
    s2_first_byte <= s1_first_byte;
  end

  // Carry the entry point from window to window
  walk_e walk;
  logic [5:0] walk_pos;
  logic walk_ts_cand;
  logic entry_valid;
  logic [5:0] entry_pos;
  logic [Lanes-1:0] starts;
  link_t exit_link;
  logic split_ts;
  logic [Lanes-1:0] ts_starts;
  logic [2:0] ts_lane;
  walk_e walk_next;
  logic [5:0] walk_pos_next;
  logic walk_ts_next;

  always_comb begin
    entry_valid = 1'b0;
    entry_pos = '0;
    split_ts = 1'b0;
    walk_next = walk;
    walk_pos_next = walk_pos;
    walk_ts_next = walk_ts_cand;

    // Pick the entry point of this window
    if (s2_valid) begin
      if (walk == WALK_IDLE) begin
        if (s2_index == OptWinW'(FirstOptWin)) begin
          entry_valid = 1'b1;
          entry_pos   = 6'd4;
        end
      end else if (walk == WALK_AT) begin
        entry_valid = 1'b1;
        entry_pos   = walk_pos;
      end else if (walk == WALK_LEN_NEXT) begin
        if (s2_first_byte < 8'd2 || s2_first_byte > MaxOptLen) begin
          walk_next = WALK_DONE;
        end else begin
          entry_valid = 1'b1;
          entry_pos = s2_first_byte[5:0] - 6'd1;
          split_ts = walk_ts_cand && (s2_first_byte == TsLen);
        end
      end
    end

    // Follow the links from the entry point
    starts = '0;
    exit_link = '{kind: LINK_END, pos: '0, ts_cand: 1'b0};
    if (entry_valid) begin
      if (entry_pos < 6'(Lanes)) begin
        starts = s2_reach[entry_pos[2:0]];
        exit_link = s2_exit[entry_pos[2:0]];
      end else begin
        exit_link = '{kind: LINK_POS, pos: entry_pos, ts_cand: 1'b0};
      end
      unique case (exit_link.kind)
        LINK_POS: begin
          walk_next = WALK_AT;
          walk_pos_next = exit_link.pos - 6'(Lanes);
        end
        LINK_LEN_NEXT: begin
          walk_next = WALK_LEN_NEXT;
          walk_ts_next = exit_link.ts_cand;
        end
        default: walk_next = WALK_DONE;
      endcase
    end

    if (s2_end) begin
      walk_next = WALK_IDLE;
    end
  end

  // Find the first timestamp option among the starts
  assign ts_starts = starts & s2_ts_here;

  always_comb begin
    ts_lane = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (ts_starts[lane]) begin
        ts_lane = 3'(lane);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      walk <= WALK_IDLE;
      walk_pos <= '0;
      walk_ts_cand <= 1'b0;
    end else begin
      walk <= walk_next;
      walk_pos <= walk_pos_next;
      walk_ts_cand <= walk_ts_next;
    end
  end

  // Keep the first timestamp option of the frame
  logic found_run;
  logic [5:0] found_pos;
  logic found_now;
  logic [5:0] found_now_pos;

  assign found_now = !found_run && (split_ts || (ts_starts != '0));
  assign found_now_pos = split_ts ? {s2_index[2:0], 3'd0} - 6'd1 : {s2_index[2:0], ts_lane};

  always_ff @(posedge clk) begin
    if (rst) begin
      found_run <= 1'b0;
      ts_valid  <= 1'b0;
      ts_found  <= 1'b0;
    end else begin
      ts_valid <= s2_end;
      if (s2_end) begin
        found_run <= 1'b0;
        ts_found  <= found_run || found_now;
      end else if (found_now) begin
        found_run <= 1'b1;
      end
    end
  end

  logic [5:0] ts_pos;

  always_ff @(posedge clk) begin
    if (found_now) begin
      found_pos <= found_now_pos;
    end
    if (s2_end) begin
      ts_pos <= found_run ? found_pos : found_now_pos;
    end
  end

  // Option bytes from offset 16, for the value fields
  logic [BufBytes-1:0][7:0] opt_bytes;

  always_ff @(posedge clk) begin
    if (opt_valid && opt_window) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        opt_bytes[6'(opt_index-OptWinW'(FirstOptWin))*6'(Lanes)+6'(lane)] <= opt_win[lane*8+:8];
      end
    end
  end

  // Read TSval and TSecr behind the kind and length bytes
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      ts_val[31-index*8-:8] = opt_bytes[6'(ts_pos-6'd14+6'(index))];
      ts_ecr[31-index*8-:8] = opt_bytes[6'(ts_pos-6'd10+6'(index))];
    end
  end
endmodule
