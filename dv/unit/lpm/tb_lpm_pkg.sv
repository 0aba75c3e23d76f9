package tb_lpm_pkg;
  import acg_pkg::*;

  typedef enum logic [1:0] {
    KIND_PAYLOAD,
    KIND_CONTROL,
    KIND_INIT
  } kind_e;

  // what the link header carries, as far as the power manager sees it
  typedef struct packed {
    kind_e      kind;
    logic [7:0] epoch;
    logic [7:0] peer_epoch;
    logic [15:0] seq;
    logic [15:0] ack;
    pm_fields_t pm;
  } flit_t;

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [LANES-1:0] mask_of(width_e width);
    case (width)
      WIDTH_X4: return 4'b1111;
      WIDTH_X2: return 4'b0011;
      WIDTH_X1: return 4'b0001;
      default:  return 4'b0000;
    endcase
  endfunction

  function automatic width_e width_of(logic [LANES-1:0] mask);
    case (mask)
      4'b1111: return WIDTH_X4;
      4'b0011: return WIDTH_X2;
      4'b0001: return WIDTH_X1;
      default: return WIDTH_IDLE;
    endcase
  endfunction

  function automatic string width_name(width_e width);
    case (width)
      WIDTH_X4: return "x4";
      WIDTH_X2: return "x2";
      WIDTH_X1: return "x1";
      default:  return "idle";
    endcase
  endfunction

endpackage
