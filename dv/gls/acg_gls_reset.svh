// shared by the reset testbenches: clock, reset from X, and the known-value check
localparam int RESET_CYCLES = 8;
localparam int CHECK_CYCLES = 200;

logic clk = 1'b0;
logic rst_n = 1'b0;
int checks = 0;
int unknown = 0;

always #1111 clk = ~clk;

task automatic check_known(input string name, input logic [63:0] value, input int bits);
  for (int i = 0; i < bits; i++) begin
    checks++;
    if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
      unknown++;
      if (unknown <= 20) $display("%0t ps: %s[%0d] is %b after reset", $time, name, i, value[i]);
    end
  end
endtask

initial begin
  repeat (RESET_CYCLES) @(posedge clk);
  #100 rst_n = 1'b1;
  repeat (CHECK_CYCLES) begin
    @(posedge clk);
    #1000 check_control();
  end
  $display("%0d control bits checked over %0d cycles, %0d unknown", checks, CHECK_CYCLES, unknown);
  if (checks > 0 && unknown == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
end
