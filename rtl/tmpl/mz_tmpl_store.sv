// Template rows and descriptors

module mz_tmpl_store
  import mz_pkg::*;
  import mz_tmpl_pkg::*;
(
    input  logic clk,
    input  logic rst,
    output logic init_done,

    // Fire row reads, always granted, data one cycle later. The pick is the
    // same as the enable, from registers of its own.
    input logic row_rd_en,
    input logic row_rd_pick,
    input logic [RowAddrW-1:0] row_rd_addr,
    output logic [RowW-1:0] row_rdata,

    // Row writes of a load
    input logic row_wr_req,
    input logic [RowAddrW-1:0] row_wr_addr,
    input logic [RowW-1:0] row_wr_data,
    output logic row_wr_gnt,

    // Row reads of the precompute, in cycles left free
    input logic row_pre_en,
    input logic [RowAddrW-1:0] row_pre_addr,
    output logic row_pre_gnt,

    // Descriptor reads for a fire, always granted
    input logic desc_fire_en,
    input logic [DescAddrW-1:0] desc_fire_addr,

    // Descriptor access of a load
    input logic desc_load_req,
    input logic desc_load_we,
    input logic [DescAddrW-1:0] desc_load_addr,
    input tmpl_desc_t desc_load_wdata,
    output logic desc_load_gnt,

    // Read data of either descriptor reader
    output tmpl_desc_t desc_rdata
);
  logic sweeping;
  logic [DescAddrW-1:0] sweep_addr;

  logic row_en;
  logic row_we;
  logic [RowAddrW-1:0] row_addr;
  logic [RowAddrW-1:0] row_other_addr;

  logic desc_en;
  logic desc_we;
  logic [DescAddrW-1:0] desc_addr;
  tmpl_desc_t desc_wdata;

  // Row port: fire reads first, then load writes, then precompute reads. The
  // sweep does not gate the row port, because it clears only descriptors and
  // no load starts before it ends. Its flag would reach every macro address.
  assign row_wr_gnt = row_wr_req && !row_rd_en;
  assign row_pre_gnt = row_pre_en && !row_rd_en && !row_wr_gnt;
  assign row_en = row_rd_en || row_wr_gnt || row_pre_gnt;
  assign row_we = row_wr_gnt;
  assign row_other_addr = row_wr_req ? row_wr_addr : row_pre_addr;
  assign row_addr = row_rd_pick ? row_rd_addr : row_other_addr;

  mz_ram_sp #(
      .Depth(CfgTemplates * RowsPerTmpl),
      .Width(RowW)
  ) u_rows (
      .clk(clk),
      .en(row_en),
      .we(row_we),
      .addr(row_addr),
      .wdata(row_wr_data),
      .rdata(row_rdata)
  );

  // Descriptor port: sweep, fire reads, then the load
  assign desc_load_gnt = desc_load_req && !desc_fire_en && !sweeping;
  assign desc_en = sweeping || desc_fire_en || desc_load_gnt;
  assign desc_we = sweeping || (desc_load_gnt && desc_load_we);
  assign desc_addr = sweeping ? sweep_addr : desc_fire_en ? desc_fire_addr : desc_load_addr;
  assign desc_wdata = sweeping ? '0 : desc_load_wdata;

  mz_ram_sp #(
      .Depth(CfgTemplates),
      .Width(DescW)
  ) u_desc (
      .clk(clk),
      .en(desc_en),
      .we(desc_we),
      .addr(desc_addr),
      .wdata(desc_wdata),
      .rdata(desc_rdata)
  );

  // Clear every descriptor after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == DescAddrW'(CfgTemplates - 1)) begin
        sweeping  <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end
endmodule
