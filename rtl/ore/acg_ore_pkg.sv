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

  // AXI protocol violations at the subordinate, in the error log
  typedef enum logic [3:0] {
    PROTO_NONE       = 4'd0,
    PROTO_BURST      = 4'd1,
    PROTO_WRAP_LEN   = 4'd2,
    PROTO_WRAP_ALIGN = 4'd3,
    PROTO_PAGE       = 4'd4,
    PROTO_ATOMIC     = 4'd5,
    PROTO_WLAST      = 4'd6
  } proto_cause_e;

  // one piece of a burst, ready for tag allocation
  typedef struct packed {
    proto_cause_e            proto;
    logic [AXI_LEN_W-1:0]    len;
    logic [AXI_BURST_W-1:0]  burst;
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

  // error log record of an AXI request
  function automatic logic [SLOT_W-1:0] axi_record(
      input logic [ADDR_W-1:0] addr, input logic [AXI_ID_MAX_W-1:0] id,
      input logic [AXI_LEN_W-1:0] len, input logic [AXI_SIZE_W-1:0] size,
      input logic [AXI_BURST_W-1:0] burst, input logic write, input logic [AXI_ATOP_W-1:0] atop,
      input logic [BEATS_W-1:0] beats_left, input logic wlast);
    return {
      31'd0,
      wlast,
      7'd0,
      beats_left,
      2'd0,
      atop,
      (atop != '0),
      write,
      burst,
      1'b0,
      size,
      len,
      id,
      addr
    };
  endfunction

endpackage
