rtl/ehn_pkg.sv
rtl/ehn_ingress_owed.sv
dv/unit/ingress/tb_ingress_owed.sv
