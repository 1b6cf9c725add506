rtl/ehn_pkg.sv
rtl/ehn_secded_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_secded_enc.sv
rtl/ehn_secded_dec.sv
rtl/ehn_tag_banks.sv
rtl/ehn_tag_syndrome.sv
rtl/ehn_tag_correct.sv
rtl/ehn_slc_tag.sv
rtl/ehn_slc_data.sv
rtl/ehn_slc_scrub.sv
rtl/ehn_slc.sv
dv/unit/slc/tb_slc.sv
