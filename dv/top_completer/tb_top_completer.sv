module tb_top_completer;

  tb_top u_tb ();

endmodule
