# Checkpoint table and counts, formal build

[tasks]
prove
bmc
walk
cover

[options]
prove: timeout 300
bmc: timeout 300
walk: timeout 600
cover: timeout 300
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 4
walk: mode bmc
walk: depth 6
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
walk: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_ckpt_vec.sv rks_ckpt.sv rks_ckpt_check.sv rks_ckpt_bind.sv rks_ckpt_formal.sv --top rks_ckpt_formal
bmc: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_ckpt_vec.sv rks_ckpt.sv rks_ckpt_check.sv rks_ckpt_bind.sv rks_ckpt_formal.sv --top rks_ckpt_formal
cover: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_ckpt_vec.sv rks_ckpt.sv rks_ckpt_check.sv rks_ckpt_bind.sv rks_ckpt_formal.sv --top rks_ckpt_formal
walk: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_FORMAL_LOW_REGS -I . rks_pkg.sv rks_ckpt_vec.sv rks_ckpt.sv rks_ckpt_check.sv rks_ckpt_bind.sv rks_ckpt_formal.sv --top rks_ckpt_formal
prep -top rks_ckpt_formal
flatten
# Assume the unit's input checks, which state what its neighbors guarantee
chformal -assert2assume */*.a_take_available */*.a_take_free_id
chformal -assert2assume */*.a_alloc_one_thread */*.a_walk_one_thread */*.a_resolve_live */*.a_restore_squash */*.a_no_walk_on_restore
chformal -assert2assume */*.a_walk_frees_held */*.a_restore_held_by_older */*.a_alloc_not_held
# Prove the table invariants by induction. The counts stay bounded, because
# no solver closes their induction step.
prove: chformal -remove */*.a_count_is_population
bmc: chformal -assert2assume */*.a_inv_next_id */*.a_inv_avail */*.a_per_thread_limit */*.a_next_id_free */*.a_restore_read
walk: chformal -assert2assume */*.a_inv_next_id */*.a_inv_avail */*.a_per_thread_limit */*.a_next_id_free */*.a_restore_read

[files]
../rtl/rks_defines.svh
../rtl/rks_assert.svh
../rtl/rks_pkg.sv
../rtl/rks_ckpt_vec.sv
../rtl/rks_ckpt.sv
rks_ckpt_check.sv
rks_ckpt_bind.sv
rks_ckpt_formal.sv
