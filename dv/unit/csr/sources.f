// the register checks loop over 64-entry tables; unrolled, they make one C++ function too large to compile quickly
--unroll-count 4
rtl/pkg/acg_pkg.sv
rtl/csr/acg_csr.sv
dv/unit/csr/tb_csr.sv
