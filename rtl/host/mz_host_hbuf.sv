// Host transmit buffer and its read ports

module mz_host_hbuf
  import mz_pkg::*;
#(
    parameter int unsigned Words = CfgHostBufBytes / 16,
    localparam int unsigned RamAddrW = $clog2(Words)
) (
    input logic clk,
    input logic rst,

    mz_hbuf_rd_if.mem hbuf_txb,
    mz_hbuf_rd_if.mem hbuf_tmpl,

    // Write beats from the command window, completed in order
    input logic wr_valid,
    output logic wr_ready,
    input logic [RamAddrW-1:0] wr_addr,
    input logic [AxiDataW-1:0] wr_data,
    input logic [AxiDataW/8-1:0] wr_strb,
    input logic wr_discard,
    input logic wr_last,
    output logic wr_last_done,

    // Reads for the command window, data HbufReadLatency cycles after rd_gnt
    input logic rd_req,
    input logic [RamAddrW-1:0] rd_addr,
    output logic rd_gnt,
    output logic rd_valid,
    output logic [AxiDataW-1:0] rd_data
);
  localparam int unsigned StrbW = AxiDataW / 8;

  typedef enum logic [1:0] {
    WB_IDLE  = 2'd0,
    WB_READ  = 2'd1,
    WB_MERGE = 2'd2,
    WB_WRITE = 2'd3
  } wb_state_e;

  typedef enum logic [2:0] {
    PORT_NONE  = 3'd0,
    PORT_TXB   = 3'd1,
    PORT_TMPL  = 3'd2,
    PORT_WRITE = 3'd3,
    PORT_READ  = 3'd4
  } port_user_e;

  // Write beat under way
  wb_state_e wb_state;
  logic [RamAddrW-1:0] wb_addr;
  logic [AxiDataW-1:0] wb_data;
  logic [StrbW-1:0] wb_strb;
  logic wb_last;
  logic wb_discard;

  // Port arbitration: datapath readers first, then the window's write and
  // read take turns
  logic write_wants;
  logic prefer_read;
  port_user_e user;
  logic ram_en;
  logic ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [AxiDataW-1:0] ram_rdata;

  assign write_wants = (wb_state == WB_READ) || (wb_state == WB_WRITE && !wb_discard);

  always_comb begin
    if (hbuf_txb.req) user = PORT_TXB;
    else if (hbuf_tmpl.req) user = PORT_TMPL;
    else if (write_wants && !(prefer_read && rd_req)) user = PORT_WRITE;
    else if (rd_req) user = PORT_READ;
    else user = PORT_NONE;
  end

  assign hbuf_txb.gnt = (user == PORT_TXB);
  assign hbuf_tmpl.gnt = (user == PORT_TMPL);
  assign rd_gnt = (user == PORT_READ);

  always_comb begin
    ram_en = (user != PORT_NONE);
    ram_we = (user == PORT_WRITE) && (wb_state == WB_WRITE);
    unique case (user)
      PORT_TXB: ram_addr = RamAddrW'(hbuf_txb.addr);
      PORT_TMPL: ram_addr = RamAddrW'(hbuf_tmpl.addr);
      PORT_WRITE: ram_addr = wb_addr;
      PORT_READ: ram_addr = rd_addr;
      default: ram_addr = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prefer_read <= 1'b0;
    end else if (user == PORT_WRITE) begin
      prefer_read <= 1'b1;
    end else if (user == PORT_READ) begin
      prefer_read <= 1'b0;
    end
  end

  mz_ram_sp #(
      .Depth(Words),
      .Width(AxiDataW)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(wb_data),
      .rdata(ram_rdata)
  );

  // Write beats: whole words go straight in, partial words are read,
  // merged and written back
  logic wb_finish;
  logic [AxiDataW-1:0] merged;

  assign wb_finish = (wb_state == WB_WRITE) && (wb_discard || user == PORT_WRITE);
  assign wr_last_done = wb_finish && wb_last;

  // Queue incoming beats, so wready never waits on this cycle's arbitration
  typedef struct packed {
    logic [RamAddrW-1:0] addr;
    logic [AxiDataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic discard;
    logic last;
  } beat_t;

  beat_t in_beat;
  beat_t in_head;
  logic in_take;
  logic in_empty;
  logic in_full;
  logic [1:0] in_count;

  assign in_beat = '{
          addr: wr_addr,
          data: wr_data,
          strb: wr_strb,
          discard: wr_discard || (wr_strb == '0),
          last: wr_last
      };
  assign wr_ready = !in_full;
  assign in_take = !in_empty && ((wb_state == WB_IDLE) || wb_finish);

  mz_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_in (
      .clk  (clk),
      .rst  (rst),
      .push (wr_valid && wr_ready),
      .wdata(in_beat),
      .pop  (in_take),
      .rdata(in_head),
      .empty(in_empty),
      .full (in_full),
      .count(in_count)
  );

  always_comb begin
    for (int lane = 0; lane < StrbW; lane++) begin
      merged[lane*8+:8] = wb_strb[lane] ? wb_data[lane*8+:8] : ram_rdata[lane*8+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wb_state <= WB_IDLE;
    end else if (in_take) begin
      if (in_head.discard || in_head.strb == '1) begin
        wb_state <= WB_WRITE;
      end else begin
        wb_state <= WB_READ;
      end
    end else begin
      unique case (wb_state)
        WB_READ: begin
          if (user == PORT_WRITE) begin
            wb_state <= WB_MERGE;
          end
        end
        WB_MERGE: wb_state <= WB_WRITE;
        WB_WRITE: begin
          if (wb_finish) begin
            wb_state <= WB_IDLE;
          end
        end
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      wb_addr <= in_head.addr;
      wb_data <= in_head.data;
      wb_strb <= in_head.strb;
      wb_last <= in_head.last;
      wb_discard <= in_head.discard;
    end else if (wb_state == WB_MERGE) begin
      wb_data <= merged;
    end
  end

  // Read data, registered once after the RAM
  port_user_e user_q;
  port_user_e user_q2;
  logic [AxiDataW-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      user_q  <= PORT_NONE;
      user_q2 <= PORT_NONE;
    end else begin
      user_q  <= user;
      user_q2 <= user_q;
    end
  end

  always_ff @(posedge clk) begin
    if (user_q == PORT_TXB || user_q == PORT_TMPL || user_q == PORT_READ) begin
      rdata_q <= ram_rdata;
    end
  end

  // Occupancy shows in full and empty
  logic unused_count;

  assign unused_count = ^in_count;

  assign hbuf_txb.rvalid = (user_q2 == PORT_TXB);
  assign hbuf_txb.rdata = rdata_q;
  assign hbuf_tmpl.rvalid = (user_q2 == PORT_TMPL);
  assign hbuf_tmpl.rdata = rdata_q;
  assign rd_valid = (user_q2 == PORT_READ);
  assign rd_data = rdata_q;
endmodule
