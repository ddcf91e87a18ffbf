// GHASH unit definitions

package mz_ghash_pkg;
  import mz_pkg::*;

  typedef logic [127:0] gblock_t;

  // Grant to product: operand register and three multiplier stages
  localparam int unsigned MulLatency = 4;
  localparam int unsigned MulLanes = 2;
  localparam int unsigned MulCtxW = 4;

  // Template rows from the template store
  localparam int unsigned RowLatency = 2;
  localparam int unsigned RowBytes = 64;
  localparam int unsigned RowBlocks = RowBytes / 16;
  localparam int unsigned StoredRows = MaxTmplBytes / RowBytes;

  // Body blocks of a record: 256 bytes and the content type byte
  localparam int unsigned RecBlocks = KsBlocksPerRecord - 1;
  localparam int unsigned BodyBlocks = MaxTmplBytes / 16;
  localparam int unsigned BlkIdxW = $clog2(RecBlocks + 1);
  localparam int unsigned BlkCountW = $clog2(MaxPatchedBlocks + 1);

  // Session hash key powers H^1 to H^19, the top one for the AAD block of a
  // 256-byte template part
  localparam int unsigned Powers = RecBlocks + 2;
  localparam int unsigned PowW = $clog2(Powers + 1);

  // Record builds in flight and the chain values each one keeps
  localparam int unsigned BuildContexts = 4;
  localparam int unsigned CtxW = $clog2(BuildContexts);
  localparam int unsigned ChainSteps = RecBlocks - 1;
  localparam int unsigned StepW = $clog2(ChainSteps + 2);

  // Template load count, wide enough that it cannot wrap while a build of
  // the template is in flight
  localparam int unsigned LoadW = 4;

  // Host-send chains, spaced so a chain's product is written back before
  // its next block reads it
  localparam int unsigned HsChains = 8;
  localparam int unsigned HsChainW = $clog2(HsChains);
  localparam int unsigned HsCountW = 11;

  // Correction taken to tag and sum out, and to its patched blocks
  localparam int unsigned FixLatency = 10;
  localparam int unsigned FixBlockLead = 3;

  // Byte sums wide enough for a whole record before the fold
  localparam int unsigned SumW = 24;

  typedef enum logic [1:0] {
    CLIENT_FIX = 2'd0,
    CLIENT_HS  = 2'd1,
    CLIENT_PRE = 2'd2
  } client_e;

  typedef struct packed {
    client_e client;
    logic [MulCtxW-1:0] ctx;
  } mul_tag_t;

  // Patched-block descriptor of a template, indices in ascending order
  typedef struct packed {
    logic [TmplLenW-1:0] len;
    logic [BlkCountW-1:0] count;
    logic [MaxPatchedBlocks-1:0][BlkIdxW-1:0] index;
  } blk_desc_t;

  // Fire-time data of a template: its descriptor and the hash key power of
  // each patched block
  typedef struct packed {
    blk_desc_t desc;
    gblock_t [MaxPatchedBlocks-1:0] power;
  } tpow_t;

  // Precompute slot of one template under one record
  typedef struct packed {
    rec_t rec;
    gblock_t tag_base;
    logic [15:0] sum;
    gblock_t [MaxPatchedBlocks-1:0] stream;
  } slot_t;

  // Body blocks of a record: n = floor(len / 16) + 1
  function automatic logic [BlkIdxW-1:0] record_blocks(input logic [TmplLenW-1:0] len);
    return BlkIdxW'(len >> 4) + BlkIdxW'(1);
  endfunction

  // Keep the bytes of body block b that lie inside the record of body length
  // len, with the content type at byte len and zeros after it
  function automatic gblock_t record_bytes(input gblock_t data, input logic [BlkIdxW-1:0] b,
                                           input logic [TmplLenW-1:0] len, input logic content);
    gblock_t result;
    logic [TmplLenW:0] j;
    for (int q = 0; q < 16; q++) begin
      j = (TmplLenW + 1)'(b) * (TmplLenW + 1)'(16) + (TmplLenW + 1)'(q);
      if (j < {1'b0, len}) begin
        result[8*q+:8] = data[8*q+:8];
      end else if (j == {1'b0, len} && content) begin
        result[8*q+:8] = 8'h17;
      end else begin
        result[8*q+:8] = 8'h00;
      end
    end
    return result;
  endfunction

  // Keystream bytes of body block b up to and including the content type
  function automatic gblock_t stream_bytes(input gblock_t data, input logic [BlkIdxW-1:0] b,
                                           input logic [TmplLenW-1:0] len);
    gblock_t result;
    logic [TmplLenW:0] j;
    for (int q = 0; q < 16; q++) begin
      j = (TmplLenW + 1)'(b) * (TmplLenW + 1)'(16) + (TmplLenW + 1)'(q);
      result[8*q+:8] = (j <= {1'b0, len}) ? data[8*q+:8] : 8'h00;
    end
    return result;
  endfunction

  // Sum of a 16-byte block as TCP payload. At an odd payload offset its odd
  // bytes are the high bytes of their words, at an even one its even bytes.
  function automatic logic [SumW-1:0] block_sum(input gblock_t data, input logic odd_offset);
    logic [11:0] even;
    logic [11:0] odd;
    even = '0;
    odd  = '0;
    for (int q = 0; q < 16; q += 2) begin
      even = even + 12'(data[8*q+:8]);
      odd  = odd + 12'(data[8*q+8+:8]);
    end
    return odd_offset ? (SumW'(odd) << 8) + SumW'(even) : (SumW'(even) << 8) + SumW'(odd);
  endfunction

  function automatic logic [15:0] fold_sum(input logic [SumW-1:0] wide);
    logic [16:0] once;
    once = {1'b0, wide[15:0]} + {9'd0, wide[SumW-1:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

  // AAD and length blocks of a record of body length len
  function automatic gblock_t aad_block(input logic [TmplLenW-1:0] len);
    logic [15:0] record_len;
    record_len = 16'(len) + 16'(TlsOverhead - 5);
    return {88'd0, record_len[7:0], record_len[15:8], 8'h03, 8'h03, 8'h17};
  endfunction

  function automatic gblock_t length_block(input logic [TmplLenW-1:0] len);
    logic [63:0] bits_c;
    bits_c = (64'(len) + 64'd1) << 3;
    return {
      bits_c[7:0],
      bits_c[15:8],
      bits_c[23:16],
      bits_c[31:24],
      bits_c[39:32],
      bits_c[47:40],
      bits_c[55:48],
      bits_c[63:56],
      8'd40,
      56'd0
    };
  endfunction

  // TLS header words: 0x1703, 0x03 and the high length byte, the low length byte
  function automatic logic [SumW-1:0] header_sum(input logic [TmplLenW-1:0] len);
    logic [15:0] record_len;
    record_len = 16'(len) + 16'(TlsOverhead - 5);
    return SumW'(16'h1703) + SumW'(16'h0300) + SumW'(record_len[15:8])
        + (SumW'(record_len[7:0]) << 8);
  endfunction
endpackage
