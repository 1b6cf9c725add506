rtl/ehn_pkg.sv
rtl/ehn_ras_csr.sv
dv/unit/common/tb_csr.sv
