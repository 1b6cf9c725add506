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
! python3 mutant_copy.py --table table.tsv --id M15 --source ehn_sf_vb.sv --out ehn_sf_vb_m15.sv
read_slang --ignore-assertions ehn_pkg.sv ehn_sf_vb.sv --top ehn_sf_vb
read_slang --ignore-assertions ehn_pkg.sv ehn_sf_vb_m15.sv --top ehn_sf_vb_m15
read_slang -DFORMAL ehn_pkg.sv ehn_sf_vb_m15_fv.sv --top ehn_sf_vb_m15_fv
prep -top ehn_sf_vb_m15_fv
flatten
cd ehn_sf_vb_m15_fv
connect -set peek_gold_valid u_gold.valid_r
connect -set peek_gold_phase u_gold.phase_r
connect -set peek_gold_data_pd u_gold.data_pd_r
connect -set peek_gold_wdog u_gold.wdog_r
connect -set peek_gold_expired u_gold.expired_r
connect -set peek_gold_report u_gold.report_r
connect -set peek_gold_alt u_gold.alt_r
connect -set peek_gold_absorbed u_gold.absorbed_r
connect -set peek_gold_abort_valid u_gold.abort_valid_r
connect -set peek_gold_freed u_gold.freed_r
connect -set peek_gold_free_valid u_gold.free_valid_r
connect -set peek_gold_tick_count u_gold.tick_count_r
connect -set peek_gold_snp_hold u_gold.snp_hold_r
connect -set peek_gold_pass_offer u_gold.pass_offer_r
connect -set peek_gold_err_valid u_gold.err_valid_r
connect -set peek_gold_addr u_gold.addr_r
connect -set peek_gold_presence u_gold.presence_r
connect -set peek_gold_owner u_gold.owner_r
connect -set peek_gold_data_src u_gold.data_src_r
connect -set peek_gold_state u_gold.state_r
connect -set peek_gold_line u_gold.line_r
connect -set peek_gold_free_line u_gold.free_line_r
connect -set peek_gold_absorb_addr u_gold.absorb_addr_r
connect -set peek_gold_err u_gold.err_r
connect -set peek_gold_abort_owner u_gold.abort_owner_r
connect -set peek_gold_snp_idx u_gold.snp_hold_idx_r
connect -set peek_gold_pass_idx u_gold.pass_offer_idx_r
connect -set peek_gold_absorb_wr u_gold.absorb_wr_r
connect -set peek_gold_absorb_slot u_gold.absorb_slot_r
connect -set peek_gold_absorb_entry u_gold.absorb_entry_r
connect -set peek_mutant_valid u_mutant.valid_r
connect -set peek_mutant_phase u_mutant.phase_r
connect -set peek_mutant_data_pd u_mutant.data_pd_r
connect -set peek_mutant_wdog u_mutant.wdog_r
connect -set peek_mutant_expired u_mutant.expired_r
connect -set peek_mutant_report u_mutant.report_r
connect -set peek_mutant_alt u_mutant.alt_r
connect -set peek_mutant_absorbed u_mutant.absorbed_r
connect -set peek_mutant_abort_valid u_mutant.abort_valid_r
connect -set peek_mutant_freed u_mutant.freed_r
connect -set peek_mutant_free_valid u_mutant.free_valid_r
connect -set peek_mutant_tick_count u_mutant.tick_count_r
connect -set peek_mutant_snp_hold u_mutant.snp_hold_r
connect -set peek_mutant_pass_offer u_mutant.pass_offer_r
connect -set peek_mutant_err_valid u_mutant.err_valid_r
connect -set peek_mutant_addr u_mutant.addr_r
connect -set peek_mutant_presence u_mutant.presence_r
connect -set peek_mutant_owner u_mutant.owner_r
connect -set peek_mutant_data_src u_mutant.data_src_r
connect -set peek_mutant_state u_mutant.state_r
connect -set peek_mutant_line u_mutant.line_r
connect -set peek_mutant_free_line u_mutant.free_line_r
connect -set peek_mutant_absorb_addr u_mutant.absorb_addr_r
connect -set peek_mutant_err u_mutant.err_r
connect -set peek_mutant_abort_owner u_mutant.abort_owner_r
connect -set peek_mutant_snp_idx u_mutant.snp_hold_idx_r
connect -set peek_mutant_pass_idx u_mutant.pass_offer_idx_r
connect -set peek_mutant_absorb_wr u_mutant.absorb_wr_r
connect -set peek_mutant_absorb_slot u_mutant.absorb_slot_r
connect -set peek_mutant_absorb_entry u_mutant.absorb_entry_r
cd ..
prove: chformal -cover -remove

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_sf_vb.sv
../mutants/table.tsv
../mutants/mutant_table.py
../mutants/mutant_copy.py
ehn_sf_vb_m15_fv.sv
