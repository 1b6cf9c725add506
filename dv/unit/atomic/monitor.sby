[tasks]
slots4
slots64

[options]
mode bmc
slots4: depth 10
slots64: depth 8
timeout 900

[engines]
smtbmc yices

[script]
slots4: read_slang --ignore-assertions ehn_pkg.sv ehn_atomic_mon.sv --top ehn_atomic_mon -GSLOTS=4
slots4: read_slang -DFORMAL ehn_pkg.sv ehn_atomic_mon_fv.sv --top ehn_atomic_mon_fv -GSLOTS=4
slots64: read_slang --ignore-assertions ehn_pkg.sv ehn_atomic_mon.sv --top ehn_atomic_mon -GSLOTS=64
slots64: read_slang -DFORMAL ehn_pkg.sv ehn_atomic_mon_fv.sv --top ehn_atomic_mon_fv -GSLOTS=64
prep -top ehn_atomic_mon_fv

[files]
../../../rtl/ehn_pkg.sv
../../../rtl/ehn_atomic_mon.sv
ehn_atomic_mon_fv.sv
