module acg_dll_crc_rem
  import acg_pkg::*;
(
    input  logic [BEAT_W-1:0] i_beat,
    input  logic              i_last,
    output logic [ CRC_W-1:0] o_rem
);

  localparam int unsigned CRC_BITS = 8 * (FLIT_BYTES - CRC_W / 8);
  localparam int unsigned LAST_BITS = CRC_BITS - BEAT_W;

  typedef logic [CRC_W-1:0][BEAT_W-1:0] tree_t;

  // row o holds the data bits that feed remainder bit o (zero initial state)
  function automatic tree_t tree_matrix();
    tree_t matrix;
    logic [CRC_W-1:0] column;
    column = CRC_POLY;
    for (int bit_index = BEAT_W - 1; bit_index >= 0; bit_index--) begin
      for (int unsigned row = 0; row < CRC_W; row++) matrix[row][bit_index] = column[row];
      column = crc_step(column);
    end
    return matrix;
  endfunction

  localparam tree_t TREE = tree_matrix();

  logic [BEAT_W-1:0] covered;

  // crc field of the last beat excluded
  assign covered = i_last ? {{(BEAT_W - LAST_BITS) {1'b0}}, i_beat[LAST_BITS-1:0]} : i_beat;

  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) o_rem[row] = ^(covered & TREE[row]);
  end

endmodule
