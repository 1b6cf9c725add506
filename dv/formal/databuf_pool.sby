[tasks]
prove
owners
bounded

[options]
timeout 900
prove: mode prove
prove: depth 1
owners: mode prove
owners: depth 1
bounded: mode bmc
bounded: depth 8

[engines]
prove: smtbmc bitwuzla
owners: smtbmc bitwuzla
bounded: smtbmc bitwuzla

[script]
read_slang --ignore-assertions ehn_pkg.sv ehn_databuf_pool.sv --top ehn_databuf_pool
read_slang -DFORMAL ehn_pkg.sv ehn_databuf_pool_fv.sv --top ehn_databuf_pool_fv
prep -top ehn_databuf_pool_fv
flatten
cd ehn_databuf_pool_fv
connect -set peek_free u_dut.free_r
connect -set peek_owed u_dut.owed_r
connect -set peek_count u_dut.count_r
connect -set peek_onehot u_dut.take_onehot_r
connect -set peek_owner_has u_dut.owner_has_r
connect -set peek_owner_line u_dut.owner_line_r
connect -set peek_line_owner u_dut.line_owner_r
cd ..
prove: chformal -remove c:f_count_mask c:f_all_free c:f_look c:f_watch c:f_owners c:f_model_free c:f_offer_count
owners: chformal -remove c:f_count_mask c:f_all_free c:f_model_free c:f_offer_count
owners: chformal -assert2assume c:f_take_fresh c:f_mask c:f_count c:f_picks c:f_freed_once c:f_owed c:f_count_free c:f_offer_held c:f_onehot
bounded: chformal -remove c:f_look c:f_watch c:f_owners

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_databuf_pool.sv
ehn_databuf_pool_fv.sv
