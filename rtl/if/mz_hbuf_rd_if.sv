// Host transmit buffer read port

// rvalid follows a granted request by HbufReadLatency cycles.
interface mz_hbuf_rd_if;
  import mz_pkg::*;

  localparam int unsigned WordAddrW = HbufAddrW - 4;

  logic req;
  logic gnt;
  logic [WordAddrW-1:0] addr;
  logic rvalid;
  logic [AxiDataW-1:0] rdata;

  modport mem(output gnt, output rvalid, output rdata, input req, input addr);
  modport reader(output req, output addr, input gnt, input rvalid, input rdata);
endinterface
