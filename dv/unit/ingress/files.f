rtl/ehn_pkg.sv
rtl/ehn_ingress_decode.sv
rtl/ehn_ingress_owed.sv
rtl/ehn_ingress_dvm.sv
rtl/ehn_ingress.sv
dv/unit/ingress/tb_ingress.sv
