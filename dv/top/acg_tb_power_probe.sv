package acg_tb_power_pkg;

  localparam int unsigned WIDE_BITS = 128;

  string site_paths[$];
  string site_labels[$];
  int unsigned site_bits[$];
  longint unsigned site_active[$];
  bit measuring;
  longint unsigned measured_cycles;

  function automatic int add_site(string path, string label, int unsigned bits);
    site_paths.push_back(path);
    site_labels.push_back(label);
    site_bits.push_back(bits);
    site_active.push_back(0);
    return site_paths.size() - 1;
  endfunction

endpackage

// counts the cycles in which one wide register's enable is active
module acg_tb_power_probe_site
  import acg_tb_power_pkg::*;
#(
    parameter string LABEL = "",
    parameter int unsigned BITS = 0
) (
    input logic i_clk,
    input logic i_enable
);

  int index;

  initial begin
    index = -1;
    if (BITS >= WIDE_BITS) index = add_site($sformatf("%m"), LABEL, BITS);
  end

  always @(posedge i_clk) if (index >= 0 && measuring && i_enable === 1'b1) site_active[index]++;

endmodule
