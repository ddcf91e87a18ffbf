// AES unit definitions

package mz_aes_pkg;
  import mz_pkg::*;

  localparam int unsigned BlockW = 128;
  localparam int unsigned Rounds = 14;
  localparam int unsigned Rounds128 = 10;
  localparam int unsigned KsSlots = 2;
  localparam int unsigned KsBlockW = 5;
  localparam int unsigned KsReadLatency = 2;

  // A host-send job covers at most a 16,384-byte record and its content type
  localparam int unsigned JobBlocksW = 11;
  localparam int unsigned JobFifoDepth = 64;

  typedef logic [BlockW-1:0] block_t;
  typedef logic [KsBlockW-1:0] ks_block_t;
  typedef logic [JobBlocksW-1:0] job_blocks_t;

  typedef enum logic [1:0] {
    BLK_HASH_KEY = 2'd0,
    BLK_REBUILD = 2'd1,
    BLK_JOB = 2'd2
  } blk_kind_e;

  // Tag carried with every block through the pipeline
  typedef struct packed {
    blk_kind_e kind;
    sid_t sid;
    gen_t gen;
    logic aes256;
    logic slot;
    ks_block_t block;
    logic last;
  } blk_tag_t;
endpackage
