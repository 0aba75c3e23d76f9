package acg_rob_pkg;

  import acg_pkg::*;

  localparam int unsigned LANES_PER_WORD = BEAT_W / SLOT_W;
  localparam int unsigned WORDS_PER_GRANULE = 2;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_MAX_W;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned TICK_W = 8;

  // a timed-out tag owes its late response: expired until its SLVERR drains, then quarantined.
  // the codes give single-bit tests to the drains and probes, which read the state most
  typedef enum logic [2:0] {
    TAG_FREE       = 3'b000,
    TAG_WAITING    = 3'b010,
    TAG_FILLING    = 3'b001,
    TAG_DONE       = 3'b011,
    TAG_EXPIRED    = 3'b111,
    TAG_QUARANTINE = 3'b100
  } tag_state_e;

  // state bits: sendable, done once sendable, and owing a late response
  localparam int unsigned STATE_SEND = 0;
  localparam int unsigned STATE_DONE = 1;
  localparam int unsigned STATE_OWED = 2;

  // static fields of a piece, written once at allocation
  typedef struct packed {
    logic [AXI_ID_MAX_W-1:0]  id;
    logic                     has_granule;
    logic [ROB_GRANULE_W-1:0] granule;
    logic                     last_piece;
    logic [BLOCK_OFS_W-1:0]   start;
    logic [AXI_SIZE_W-1:0]    size;
    logic [BEATS_W-1:0]       beats;
    logic [GEN_W-1:0]         gen;
    logic                     local_err;
    logic [AXI_RESP_W-1:0]    local_resp;
  } piece_t;

  localparam int unsigned PIECE_W = $bits(piece_t);

  // one word write into a granule
  typedef struct packed {
    logic [ROB_GRANULE_W-1:0]  granule;
    logic [LANES_PER_WORD-1:0] mask;
    logic [BEAT_W-1:0]         data;
  } word_write_t;

  // free tag and its next generation
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [TAG_W-1:0] tag;
  } tag_entry_t;

  function automatic logic [AXI_RESP_W-1:0] worse_resp(input logic [AXI_RESP_W-1:0] a,
                                                       input logic [AXI_RESP_W-1:0] b);
    if (a[1] || b[1]) return (a > b) ? a : b;
    return a & b;
  endfunction

endpackage
