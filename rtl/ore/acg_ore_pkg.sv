package acg_ore_pkg;

  import acg_pkg::*;

  // address channel fields common to AR and AW
  typedef struct packed {
    logic [AXI_ID_MAX_W-1:0] id;
    logic [ADDR_W-1:0]       addr;
    logic [AXI_LEN_W-1:0]    len;
    logic [AXI_SIZE_W-1:0]   size;
    logic [AXI_BURST_W-1:0]  burst;
    logic [AXI_ATOP_W-1:0]   atop;
  } areq_t;

  // one piece of a burst, ready for tag allocation
  typedef struct packed {
    logic [AXI_ID_MAX_W-1:0] id;
    logic [OPCODE_W-1:0]     opcode;
    logic                    local_err;
    logic [AXI_RESP_W-1:0]   local_resp;
    logic [NODE_W-1:0]       dst;
    logic [ADDR_W-1:0]       addr;
    logic [BLOCK_OFS_W-1:0]  first_ofs;
    logic [BLOCK_OFS_W-1:0]  last_ofs;
    logic [BLOCK_OFS_W-1:0]  len_m1;
    logic [AXI_SIZE_W-1:0]   size;
    logic [AXI_ATOP_W-1:0]   atop;
    logic [BEATS_W-1:0]      beats;
    logic [BEATS_W-1:0]      wbeats;
    logic                    on_r;
    logic                    on_b;
    logic                    last_piece;
  } piece_t;

endpackage
