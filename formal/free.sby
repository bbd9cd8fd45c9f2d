# Free list conservation and exclusive ownership, formal build

[tasks]
prove
bmc
count
cover

[options]
prove: timeout 300
bmc: timeout 600
count: timeout 300
cover: timeout 300
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 6
count: mode bmc
count: depth 4
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
count: abc bmc3
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_free_list.sv rks_free.sv rks_free_list_check.sv rks_free_bind.sv rks_free_formal.sv --top rks_free_formal
prep -top rks_free_formal
flatten
# Assume the unit's input checks, which state what its neighbors guarantee
chformal -assert2assume */*.a_pop_promised */*.a_alloc_count */*.a_alloc_order */*.a_no_double_free */*.a_restore_count */*.a_occ_underflow
chformal -assert2assume */*.a_alloc_rn1_thread */*.a_no_fp_*
# Prove the queue, pick and limit invariants by induction. The counting
# properties stay bounded, because no solver closes their induction step, and
# the bounded tasks leave out what the proof covers.
prove: chformal -remove */*.a_free_count */*.a_conservation */*.a_inv_queue_free */*.a_inv_free_pool */*.a_inv_occ_pool */*.a_inv_bitmap_free
bmc: chformal -remove */*.a_free_count */*.a_inv_bitmap_free */*.a_queue_exclusive */*.a_pop_present */*.a_promise_range */*.a_queue_bound */*.a_queue_count */*.a_inv_queue_range */*.a_inv_promise_room */*.a_inv_limit_room */*.a_inv_limit_width
count: chformal -remove */*.a_conservation */*.a_inv_queue_free */*.a_inv_free_pool */*.a_inv_occ_pool */*.a_queue_exclusive */*.a_pop_present */*.a_promise_range */*.a_queue_bound */*.a_queue_count */*.a_inv_queue_range */*.a_inv_promise_room */*.a_inv_limit_room */*.a_inv_limit_width

[files]
../rtl/rks_defines.svh
../rtl/rks_assert.svh
../rtl/rks_pkg.sv
../rtl/rks_free_list.sv
../rtl/rks_free.sv
rks_free_list_check.sv
rks_free_bind.sv
rks_free_formal.sv
