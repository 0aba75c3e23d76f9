module acg_tb_apb
  import acg_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input  logic        i_clk,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  int unsigned accesses;
  int unsigned wait_limit;
  bit busy;
  longint unsigned released;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    accesses = 0;
    wait_limit = 64;
    busy = 0;
    released = NEVER;
  end

  // called at a clock edge, so the setup phase starts at once
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    int unsigned waits;
    // a setup phase never starts on the edge that ends the previous access, because Verilator
    // does not keep the order of the two PSEL assignments made in one step
    while (busy || released == cycle) @(posedge i_clk);
    busy = 1;
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= wdata;
    o_pstrb   <= write ? strobe : 4'h0;
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge i_clk);
      waits++;
      if (waits > wait_limit) begin
        tb_error($sformatf("node %0d APB: no PREADY at %h", NODE, addr));
        break;
      end
    end while (!i_pready);
    rdata = i_prdata;
    error = i_pslverr;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
    accesses++;
    released = cycle;
    busy = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    access(1'b1, addr, data, 4'hF, unused, error);
    tb_check(!error, $sformatf("node %0d APB write %h: PSLVERR", NODE, addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    access(1'b0, addr, '0, 4'h0, data, error);
    tb_check(!error, $sformatf("node %0d APB read %h: PSLVERR", NODE, addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read(addr, data);
    tb_check(data == expected, $sformatf("node %0d APB read %h: %h, expected %h", NODE, addr,
                                         data, expected));
  endtask

  logic setup_q;
  logic [11:0] paddr_q;

  always @(posedge i_clk) begin
    setup_q <= o_psel && !o_penable;
    paddr_q <= o_paddr;
  end

  assert property (@(posedge i_clk) cycle > 1 && setup_q |-> o_psel && o_penable &&
                   o_paddr == paddr_q);

endmodule
