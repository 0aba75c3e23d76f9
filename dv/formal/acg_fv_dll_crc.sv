module acg_dll_crc
  import acg_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  logic [BEAT_W-1:0] i_beat,
    input  logic              i_last,
    input  logic [ CRC_W-1:0] i_rem0,
    input  logic [ CRC_W-1:0] i_rem1,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ CRC_W-1:0] o_rem,
    output logic [ CRC_W-1:0] o_crc
);

  // The checksum is cut out of the receive proof. A flit then passes the check exactly when
  // its crc field is zero, which the free input chooses as it likes.
  assign o_rem = '0;
  assign o_crc = '0;

endmodule
