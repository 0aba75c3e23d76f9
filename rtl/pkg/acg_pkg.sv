package acg_pkg;

  // datapath geometry
  localparam int unsigned BEAT_W = 1024;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned SLOT_W = 128;
  localparam int unsigned SLOT_BYTES = SLOT_W / 8;
  localparam int unsigned SLOTS_PER_BEAT = BEAT_W / SLOT_W;
  localparam int unsigned PAY_SLOTS = SLOTS_PER_BEAT - 1;
  localparam int unsigned PAY_W = PAY_SLOTS * SLOT_W;
  localparam int unsigned FLIT_BEATS = 2;
  localparam int unsigned FLIT_BYTES = FLIT_BEATS * BEAT_BYTES;
  localparam int unsigned BLOCK_BYTES = 256;
  localparam int unsigned BLOCK_CHUNKS = BLOCK_BYTES / SLOT_BYTES;
  localparam int unsigned CHUNK_W = $clog2(BLOCK_CHUNKS);
  localparam int unsigned BLOCK_OFS_W = $clog2(BLOCK_BYTES);
  localparam int unsigned MASK_SLOTS = BLOCK_BYTES / SLOT_W;
  localparam int unsigned SLOT_KIND_W = 2;
  localparam int unsigned SLOT_MAP_W = PAY_SLOTS * SLOT_KIND_W;
  localparam int unsigned CRC_W = 32;
  // ieee 802.3, reflected
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  // axi
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = BEAT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_MAX_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_ATOP_W = 6;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned M_ID_W = 8;
  localparam int unsigned BEATS_W = 9;

  // link and transaction layer
  localparam int unsigned NODE_W = 6;
  localparam int unsigned NUM_NODES = 1 << NODE_W;
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned NAK_W = 2;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned CREDIT_W = 12;
  localparam int unsigned NUM_CREDITS = 4;
  localparam int unsigned TAG_W = 9;
  localparam int unsigned NUM_TAGS = 1 << TAG_W;
  localparam int unsigned GEN_W = 3;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned LANES = 4;
  localparam int unsigned WIDTH_CODE_W = 2;

  // storage sizes
  localparam int unsigned ROB_GRANULES = 256;
  localparam int unsigned ROB_GRANULE_W = $clog2(ROB_GRANULES);
  localparam int unsigned IBC_HDR_ENTRIES = 512;
  localparam int unsigned IBC_HDR_W = $clog2(IBC_HDR_ENTRIES);
  localparam int unsigned IBC_GRANULES = 128;
  localparam int unsigned IBC_GRANULE_W = $clog2(IBC_GRANULES);
  localparam int unsigned IBC_IRT_ENTRIES = 128;
  localparam int unsigned REPLAY_FLITS = 144;
  localparam int unsigned REPLAY_WORDS = REPLAY_FLITS * FLIT_BEATS;
  localparam int unsigned REPLAY_WORD_W = PAY_W + SLOT_MAP_W;
  localparam int unsigned NUM_WINDOWS = 64;
  localparam int unsigned WINDOW_W = $clog2(NUM_WINDOWS);
  localparam int unsigned WINDOW_LSB = 12;
  localparam int unsigned NUM_SOURCES = NUM_NODES;
  localparam int unsigned ADMIT_W = 8;
  localparam int unsigned REQ_LIMIT_W = 10;
  localparam int unsigned WR_LIMIT_W = 8;
  localparam int unsigned HOLD_HDR_W = 10;
  localparam int unsigned HOLD_GRANULE_W = 8;

  // default credit grants advertised in init flits
  localparam logic [CREDIT_W-1:0] GRANT_REQ_HDR = CREDIT_W'(IBC_HDR_ENTRIES);
  localparam logic [CREDIT_W-1:0] GRANT_REQ_DATA = CREDIT_W'(IBC_GRANULES);
  localparam logic [CREDIT_W-1:0] GRANT_RSP_HDR = CREDIT_W'(NUM_TAGS);
  localparam logic [CREDIT_W-1:0] GRANT_RSP_DATA = CREDIT_W'(ROB_GRANULES);

  // reset values of the limit tables
  localparam int unsigned DST_REQ_LIMIT = 256;
  localparam int unsigned DST_WRITE_LIMIT = 128;
  localparam int unsigned HOLD_HDR_LIMIT = 512;
  localparam int unsigned HOLD_GRANULE_LIMIT = 128;

  // local manager ids
  localparam logic [M_ID_W-1:0] MID_READ_BASE = 8'h00;
  localparam logic [M_ID_W-1:0] MID_WRITE_BASE = 8'h40;
  localparam logic [M_ID_W-1:0] MID_ATOMIC_BASE = 8'h80;
  localparam int unsigned ATOMIC_POOL = 8;

  typedef enum logic [1:0] {
    FLIT_PAYLOAD = 2'd0,
    FLIT_CONTROL = 2'd1,
    FLIT_INIT    = 2'd2
  } flit_kind_e;

  typedef enum logic [SLOT_KIND_W-1:0] {
    SLOT_EMPTY  = 2'd0,
    SLOT_HEADER = 2'd1,
    SLOT_DATA   = 2'd2
  } slot_kind_e;

  typedef enum logic {
    VC_REQ = 1'b0,
    VC_RSP = 1'b1
  } vc_e;

  typedef enum logic [OPCODE_W-1:0] {
    OP_READ           = 4'h0,
    OP_WRITE          = 4'h1,
    OP_ATOMIC_STORE   = 4'h2,
    OP_ATOMIC_LOAD    = 4'h3,
    OP_ATOMIC_SWAP    = 4'h4,
    OP_ATOMIC_COMPARE = 4'h5,
    OP_READ_RESP      = 4'h8,
    OP_WRITE_RESP     = 4'h9,
    OP_ATOMIC_RESP    = 4'hA
  } opcode_e;

  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef enum logic [AXI_BURST_W-1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  // awatop[5:4]
  typedef enum logic [1:0] {
    ATOP_NONE  = 2'b00,
    ATOP_STORE = 2'b01,
    ATOP_LOAD  = 2'b10,
    ATOP_OTHER = 2'b11
  } atop_kind_e;

  localparam logic [AXI_ATOP_W-1:0] ATOP_SWAP = 6'b110000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_COMPARE = 6'b110001;

  // awatop[2:0] for store and load
  typedef enum logic [2:0] {
    AOP_ADD  = 3'd0,
    AOP_CLR  = 3'd1,
    AOP_EOR  = 3'd2,
    AOP_SET  = 3'd3,
    AOP_SMAX = 3'd4,
    AOP_SMIN = 3'd5,
    AOP_UMAX = 3'd6,
    AOP_UMIN = 3'd7
  } atomic_op_e;

  typedef enum logic [WIDTH_CODE_W-1:0] {
    WIDTH_IDLE = 2'd0,
    WIDTH_X1   = 2'd1,
    WIDTH_X2   = 2'd2,
    WIDTH_X4   = 2'd3
  } width_e;

  typedef enum logic [1:0] {
    CR_REQ_HDR  = 2'd0,
    CR_REQ_DATA = 2'd1,
    CR_RSP_HDR  = 2'd2,
    CR_RSP_DATA = 2'd3
  } credit_e;

  typedef logic [NUM_CREDITS-1:0][CREDIT_W-1:0] credit_vec_t;

  localparam int unsigned TXN_HDR_USED = 1 + OPCODE_W + 2 * NODE_W + TAG_W + GEN_W + ADDR_W +
      BLOCK_OFS_W + 2 * CHUNK_W + 2 + AXI_SIZE_W + AXI_ATOP_W + AXI_RESP_W;

  // transaction header, one slot
  typedef struct packed {
    logic [SLOT_W-TXN_HDR_USED-1:0] rsvd;
    logic [AXI_RESP_W-1:0]          resp;
    logic [AXI_ATOP_W-1:0]          atop;
    logic [AXI_SIZE_W-1:0]          size;
    logic                           has_mask;
    logic                           has_data;
    logic [CHUNK_W-1:0]             last_chunk;
    logic [CHUNK_W-1:0]             first_chunk;
    logic [BLOCK_OFS_W-1:0]         len_m1;
    logic [ADDR_W-1:0]              addr;
    logic [GEN_W-1:0]               gen;
    logic [TAG_W-1:0]               tag;
    logic [NODE_W-1:0]              dst;
    logic [NODE_W-1:0]              src;
    logic [OPCODE_W-1:0]            opcode;
    logic                           vc;
  } txn_hdr_t;

  localparam int unsigned PM_W = 10;
  localparam int unsigned LINK_HDR_USED = 2 + 2 * SEQ_W + NAK_W + NUM_CREDITS * CREDIT_W +
      2 * EPOCH_W + PM_W + NODE_W + SLOT_MAP_W;

  // power-management fields of the link header
  typedef struct packed {
    logic [1:0]              id;
    logic [LANES-1:0]        mask;
    logic                    quiesced;
    logic                    agree;
    logic [WIDTH_CODE_W-1:0] target;
  } pm_fields_t;

  // link header, slot 0 of beat 0
  typedef struct packed {
    logic [SLOT_W-LINK_HDR_USED-1:0] rsvd;
    logic [SLOT_MAP_W-1:0]           slot_map;
    logic [NODE_W-1:0]               node;
    pm_fields_t                      pm;
    logic [EPOCH_W-1:0]              peer_epoch;
    logic [EPOCH_W-1:0]              epoch;
    credit_vec_t                     credit;
    logic [NAK_W-1:0]                nak;
    logic [SEQ_W-1:0]                ack;
    logic [SEQ_W-1:0]                seq;
    logic [1:0]                      kind;
  } link_hdr_t;

  // link trailer, slot 7 of beat 1
  typedef struct packed {
    logic [CRC_W-1:0]                   crc;
    logic [SLOT_W-CRC_W-SLOT_MAP_W-1:0] rsvd;
    logic [SLOT_MAP_W-1:0]              slot_map;
  } link_trl_t;

  // one payload beat: seven slots and their kinds
  typedef struct packed {
    logic [SLOT_MAP_W-1:0] map;
    logic [PAY_W-1:0]      slots;
  } pay_beat_t;

  // a whole transaction as queued for the packer
  typedef struct packed {
    logic [BLOCK_CHUNKS-1:0][SLOT_W-1:0] data;
    logic [MASK_SLOTS-1:0][SLOT_W-1:0]   mask;
    txn_hdr_t                            hdr;
  } txn_t;

  // per-slot routing from the unpacker
  typedef struct packed {
    logic               valid;
    logic               is_new;
    logic               is_mask;
    logic [CHUNK_W-1:0] chunk;
    logic               last;
  } slot_info_t;

  typedef slot_info_t [PAY_SLOTS-1:0] slot_info_vec_t;

  // causes of a malformed flit, in the first-error log
  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_SLOT_KIND     = 4'd1,
    CAUSE_ORPHAN_DATA   = 4'd2,
    CAUSE_EMPTY_IN_TXN  = 4'd3,
    CAUSE_HEADER_IN_TXN = 4'd4,
    CAUSE_SECOND_HEADER = 4'd5,
    CAUSE_BAD_HEADER    = 4'd6,
    CAUSE_LINK_HEADER   = 4'd7
  } err_cause_e;

  localparam int unsigned FLIT_SLOT_W = 4;
  localparam int unsigned ERR_CAUSE_W = 4;

  // One error report: a cause whose codes belong to its log class (err_cause_e for malformed
  // flits), a slot or index, and the failing header's 16 bytes.
  typedef struct packed {
    logic                   valid;
    logic [ERR_CAUSE_W-1:0] cause;
    logic [FLIT_SLOT_W-1:0] slot;
    logic [SLOT_W-1:0]      data;
  } err_report_t;

  // error log classes, one first-error log each
  typedef enum logic [3:0] {
    ERR_MALFORMED       = 4'd0,
    ERR_CRC             = 4'd1,
    ERR_NAK             = 4'd2,
    ERR_REPLAY_LIMIT    = 4'd3,
    ERR_LINK_DOWN       = 4'd4,
    ERR_TIMEOUT         = 4'd5,
    ERR_LATE_RSP        = 4'd6,
    ERR_DECERR          = 4'd7,
    ERR_SLVERR          = 4'd8,
    ERR_CREDIT_OVERFLOW = 4'd9,
    ERR_AXI_PROTOCOL    = 4'd10
  } err_class_e;

  localparam int unsigned NUM_ERR_CLASSES = 11;

  typedef err_report_t [NUM_ERR_CLASSES-1:0] err_report_vec_t;

  // outbound piece registered with the reorder unit at tag allocation
  typedef struct packed {
    logic [AXI_ID_MAX_W-1:0] id;
    logic                    on_r;
    logic                    on_b;
    logic                    needs_granule;
    logic                    local_err;
    logic [AXI_RESP_W-1:0]   local_resp;
    logic                    last_piece;
    logic [BLOCK_OFS_W-1:0]  start;
    logic [AXI_SIZE_W-1:0]   size;
    logic [BEATS_W-1:0]      beats;
    logic [NODE_W-1:0]       dst;
  } alloc_t;

  // window table entry, 4 KB granularity
  typedef struct packed {
    logic                         enable;
    logic [NODE_W-1:0]            dst;
    logic [ADDR_W-WINDOW_LSB-1:0] mask;
    logic [ADDR_W-WINDOW_LSB-1:0] base;
  } window_t;

  // requester limits toward one destination node
  typedef struct packed {
    logic [WR_LIMIT_W-1:0]  write;
    logic [REQ_LIMIT_W-1:0] req;
  } dst_limit_t;

  // completer hold limits for one source node
  typedef struct packed {
    logic [HOLD_GRANULE_W-1:0] granule;
    logic [HOLD_HDR_W-1:0]     hdr;
  } hold_limit_t;

  // power manager settings
  typedef struct packed {
    logic        predict_enable;
    logic        idle_enable;
    logic        force_enable;
    width_e      force_width;
    logic [15:0] window;
    logic [15:0] upper;
    logic [15:0] lower;
    logic [7:0]  backlog;
    logic [15:0] dwell;
    logic [7:0]  idle_windows;
  } pm_cfg_t;

  // settings from the register block
  typedef struct packed {
    pm_cfg_t           pm;
    logic [NODE_W-1:0] node_id;
    logic              link_enable;
    credit_vec_t       grant;
    logic [15:0]       tag_timeout;
    logic [7:0]        replay_limit;
    logic [15:0]       replay_timeout;
    logic [7:0]        ack_delay;
    logic [7:0]        ctrl_interval;
    logic [7:0]        rsp_grant_limit;
    logic [3:0]        atomic_retry_limit;
  } csr_cfg_t;

  // one-cycle event pulses to the counters
  typedef struct packed {
    logic flit_tx_payload;
    logic flit_tx_control;
    logic flit_tx_init;
    logic flit_rx_payload;
    logic flit_rx_control;
    logic flit_rx_init;
    logic crc_error;
    logic nak_tx;
    logic replay;
    logic link_down;
    logic peer_reset;
    logic tag_timeout;
    logic late_response;
    logic decerr_tx;
    logic slverr_tx;
    logic malformed;
    logic hold_excess;
    logic nak_rx;
    logic replay_limit;
    logic width_change;
    logic rsp_dropped;
    logic credit_overflow;
    logic axi_protocol;
  } csr_event_t;

  function automatic logic [SLOT_KIND_W-1:0] slot_kind(input logic [SLOT_MAP_W-1:0] map,
                                                       input int unsigned slot);
    return map[slot*SLOT_KIND_W+:SLOT_KIND_W];
  endfunction

  function automatic logic [SLOT_W-1:0] pay_slot(input logic [PAY_W-1:0] slots,
                                                 input int unsigned slot);
    return slots[slot*SLOT_W+:SLOT_W];
  endfunction

  // one bit of the reflected crc register
  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] state);
    return (state >> 1) ^ (state[0] ? CRC_POLY : '0);
  endfunction

  // Beats travel through the transmit stages as link fields and payload slots. A beat whose
  // slots are all zero leaves the slot registers untouched, and the zeros are put back here.
  function automatic logic [BEAT_W-1:0] wire_beat(input logic [LINK_HDR_USED-1:0] link,
                                                  input logic full, input logic [PAY_W-1:0] slots,
                                                  input logic last, input logic [CRC_W-1:0] crc);
    logic      [PAY_W-1:0] payload;
    link_hdr_t             head;
    link_trl_t             tail;
    payload                 = full ? slots : '0;
    head                    = '0;
    head[LINK_HDR_USED-1:0] = link;
    tail                    = '0;
    tail.slot_map           = link[SLOT_MAP_W-1:0];
    tail.crc                = crc;
    return last ? {tail, payload} : {payload, head};
  endfunction

endpackage
