[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 6
timeout 900

[engines]
smtbmc bitwuzla

[script]
! python3 mutant_copy.py --table table.tsv --id M45 --source ehn_dvm_cast.sv --out ehn_dvm_cast_m45.sv
read_slang --ignore-assertions ehn_pkg.sv ehn_dvm_cast.sv --top ehn_dvm_cast
read_slang --ignore-assertions ehn_pkg.sv ehn_dvm_cast_m45.sv --top ehn_dvm_cast_m45
read_slang -DFORMAL ehn_pkg.sv ehn_dvm_cast_m45_fv.sv --top ehn_dvm_cast_m45_fv
prep -top ehn_dvm_cast_m45_fv
flatten
cd ehn_dvm_cast_m45_fv
connect -set peek_gold_active u_gold.active_r
connect -set peek_gold_flit_valid u_gold.flit_valid_r
connect -set peek_gold_flit_part2 u_gold.flit_part2_r
connect -set peek_gold_hold u_gold.hold_r
connect -set peek_gold_hold_dvm u_gold.hold_dvm_r
connect -set peek_gold_last_dvm u_gold.last_dvm_r
connect -set peek_gold_snp_wait u_gold.snp_wait_r
connect -set peek_gold_todo u_gold.todo_r
connect -set peek_gold_got u_gold.got_r
connect -set peek_gold_id u_gold.id_r
connect -set peek_gold_src u_gold.src_r
connect -set peek_gold_qos u_gold.qos_r
connect -set peek_gold_part1 u_gold.part1_r
connect -set peek_gold_part2 u_gold.part2_r
connect -set peek_gold_flit u_gold.flit_r
connect -set peek_gold_flit_target u_gold.flit_target_r
connect -set peek_mutant_active u_mutant.active_r
connect -set peek_mutant_flit_valid u_mutant.flit_valid_r
connect -set peek_mutant_flit_part2 u_mutant.flit_part2_r
connect -set peek_mutant_hold u_mutant.hold_r
connect -set peek_mutant_hold_dvm u_mutant.hold_dvm_r
connect -set peek_mutant_last_dvm u_mutant.last_dvm_r
connect -set peek_mutant_snp_wait u_mutant.snp_wait_r
connect -set peek_mutant_todo u_mutant.todo_r
connect -set peek_mutant_got u_mutant.got_r
connect -set peek_mutant_id u_mutant.id_r
connect -set peek_mutant_src u_mutant.src_r
connect -set peek_mutant_qos u_mutant.qos_r
connect -set peek_mutant_part1 u_mutant.part1_r
connect -set peek_mutant_part2 u_mutant.part2_r
connect -set peek_mutant_flit u_mutant.flit_r
connect -set peek_mutant_flit_target u_mutant.flit_target_r
connect -set peek_gold_pick u_gold.pick
connect -set peek_mutant_pick u_mutant.pick
cd ..
prove: chformal -cover -remove

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_dvm_cast.sv
../mutants/table.tsv
../mutants/mutant_table.py
../mutants/mutant_copy.py
ehn_dvm_cast_m45_fv.sv
