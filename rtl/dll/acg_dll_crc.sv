module acg_dll_crc
  import acg_pkg::*;
(
    input  logic [BEAT_W-1:0] i_beat,
    input  logic              i_last,
    output logic [ CRC_W-1:0] o_rem,
    input  logic [ CRC_W-1:0] i_rem0,
    input  logic [ CRC_W-1:0] i_rem1,
    output logic [ CRC_W-1:0] o_crc
);

  // stage 1
  acg_dll_crc_rem u_rem (
      .i_beat(i_beat),
      .i_last(i_last),
      .o_rem (o_rem)
  );

  // stage 2
  acg_dll_crc_fold u_fold (
      .i_rem0(i_rem0),
      .i_rem1(i_rem1),
      .o_crc (o_crc)
  );

endmodule
