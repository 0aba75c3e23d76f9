module acg_dll_crc_fold
  import acg_pkg::*;
(
    input  logic [CRC_W-1:0] i_rem0,
    input  logic [CRC_W-1:0] i_rem1,
    output logic [CRC_W-1:0] o_crc
);

  localparam int unsigned CRC_BITS = 8 * (FLIT_BYTES - CRC_W / 8);
  localparam int unsigned LAST_BITS = CRC_BITS - BEAT_W;

  typedef logic [CRC_W-1:0][CRC_W-1:0] square_t;

  function automatic logic [CRC_W-1:0] unstep(input logic [CRC_W-1:0] state);
    logic low;
    low = state[CRC_W-1];
    return ((state ^ (low ? CRC_POLY : '0)) << 1) | CRC_W'(low);
  endfunction

  // state advance over the first beat, then back over the unused crc bytes
  function automatic square_t advance_matrix(input int unsigned forward, input int unsigned back);
    square_t matrix;
    logic [CRC_W-1:0] column;
    for (int unsigned col = 0; col < CRC_W; col++) begin
      column      = '0;
      column[col] = 1'b1;
      for (int unsigned n = 0; n < forward; n++) column = crc_step(column);
      for (int unsigned n = 0; n < back; n++) column = unstep(column);
      for (int unsigned row = 0; row < CRC_W; row++) matrix[row][col] = column[row];
    end
    return matrix;
  endfunction

  function automatic logic [CRC_W-1:0] seed_term();
    logic [CRC_W-1:0] state;
    state = '1;
    for (int unsigned n = 0; n < CRC_BITS; n++) state = crc_step(state);
    return ~state;
  endfunction

  localparam square_t ADVANCE = advance_matrix(LAST_BITS, 0);
  localparam square_t REWIND = advance_matrix(0, BEAT_W - LAST_BITS);
  localparam logic [CRC_W-1:0] SEED = seed_term();

  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      o_crc[row] = ^(i_rem0 & ADVANCE[row]) ^ ^(i_rem1 & REWIND[row]) ^ SEED[row];
    end
  end

endmodule
