rtl/pkg/acg_pkg.sv
rtl/csr/acg_csr.sv
dv/unit/csr/tb_csr.sv
