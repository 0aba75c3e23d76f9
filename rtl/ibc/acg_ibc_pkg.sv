package acg_ibc_pkg;

  import acg_pkg::*;

  localparam int unsigned SLOT_IDX_W = $clog2(ATOMIC_POOL);
  localparam int unsigned IRT_W = $clog2(IBC_IRT_ENTRIES);
  localparam int unsigned BLOCK_TAG_W = 20;
  localparam int unsigned WAKE_W = 8;
  localparam int unsigned SRC_W = NODE_W;
  localparam int unsigned WORD_GROUPS = BEAT_W / SLOT_W;
  localparam int unsigned BANK_GROUPS = WORD_GROUPS + 1;
  localparam int unsigned BANK_W = BANK_GROUPS * SLOT_W;
  localparam int unsigned WIN_BYTES = 32;
  localparam int unsigned WIN_W = WIN_BYTES * 8;

  typedef enum logic [1:0] {
    ERR_NONE = 2'd0,
    ERR_SLV  = 2'd1,
    ERR_DEC  = 2'd2
  } parse_err_e;

  typedef enum logic [1:0] {
    HZ_NONE   = 2'd0,
    HZ_WRITE  = 2'd1,
    HZ_ATOMIC = 2'd2
  } hz_kind_e;

  // header buffer entry
  typedef struct packed {
    logic [EPOCH_W-1:0]       epoch;
    logic [IBC_GRANULE_W-1:0] granule;
    parse_err_e               err;
    logic [AXI_ATOP_W-1:0]    atop;
    logic [AXI_SIZE_W-1:0]    size;
    logic                     has_mask;
    logic                     has_data;
    logic [CHUNK_W-1:0]       last_chunk;
    logic [CHUNK_W-1:0]       first_chunk;
    logic [BLOCK_OFS_W-1:0]   len_m1;
    logic [ADDR_W-1:0]        addr;
    logic [GEN_W-1:0]         gen;
    logic [TAG_W-1:0]         tag;
    logic [NODE_W-1:0]        dst;
    logic [SRC_W-1:0]         src;
    logic [OPCODE_W-1:0]      opcode;
  } entry_t;

  // issued-request context
  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    hz_kind_e               hz;
    logic [BLOCK_TAG_W-1:0] block_tag;
    logic [AXI_ATOP_W-1:0]  atop;
    logic [AXI_SIZE_W-1:0]  size;
    logic [CHUNK_W-1:0]     last_chunk;
    logic [CHUNK_W-1:0]     first_chunk;
    logic [BLOCK_OFS_W-1:0] len_m1;
    logic [ADDR_W-1:0]      addr;
    logic [GEN_W-1:0]       gen;
    logic [TAG_W-1:0]       tag;
    logic [SRC_W-1:0]       src;
    logic [OPCODE_W-1:0]    opcode;
  } ctx_t;

  typedef enum logic [1:0] {
    JOB_WRITE  = 2'd0,
    JOB_OPND   = 2'd1,
    JOB_DROP   = 2'd2,
    JOB_ATOMIC = 2'd3
  } job_kind_e;

  // write-data buffer job, in AW order
  typedef struct packed {
    job_kind_e                kind;
    logic [IBC_GRANULE_W-1:0] granule;
    logic                     first_word;
    logic                     last_word;
    logic                     has_mask;
    logic [BLOCK_OFS_W-1:0]   start;
    logic [BLOCK_OFS_W-1:0]   stop;
    logic [SLOT_IDX_W-1:0]    slot;
    logic                     credit;
    logic [EPOCH_W-1:0]       epoch;
  } job_t;

  // staged word write into one bank
  typedef struct packed {
    logic [IBC_GRANULE_W-1:0] granule;
    logic [BANK_GROUPS-1:0]   groups;
    logic [BANK_W-1:0]        data;
  } stage_t;

  // atomic issue request
  typedef struct packed {
    logic [IRT_W-1:0]      irt;
    logic [ADDR_W-1:0]     addr;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_ATOP_W-1:0] atop;
  } atomic_req_t;

  // blocks of one 256 MB region never share a tag
  function automatic logic [BLOCK_TAG_W-1:0] block_tag(input logic [ADDR_W-1:BLOCK_OFS_W] block);
    return block[BLOCK_OFS_W+:BLOCK_TAG_W] ^ block[ADDR_W-1-:BLOCK_TAG_W];
  endfunction

  // worse of two responses, decerr over slverr over okay and exokay
  function automatic logic [AXI_RESP_W-1:0] worst_resp(input logic [AXI_RESP_W-1:0] a,
                                                       input logic [AXI_RESP_W-1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    if (a == RESP_OKAY || b == RESP_OKAY) return RESP_OKAY;
    return RESP_EXOKAY;
  endfunction

endpackage
