# Free list conservation and exclusive ownership, formal build

[tasks]
bmc
count
cover

[options]
bmc: mode bmc
bmc: depth 7
count: mode bmc
count: depth 4
cover: mode cover
cover: depth 4

[engines]
bmc: abc bmc3
count: abc bmc3
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_free_list.sv rks_free.sv rks_free_formal.sv --top rks_free_formal
prep -top rks_free_formal
flatten
# Assume the unit's input checks, which state what its neighbors guarantee
chformal -assert2assume */*.a_pop_promised */*.a_alloc_count */*.a_alloc_order */*.a_no_double_free */*.a_restore_count */*.a_occ_underflow
chformal -assert2assume */*.a_alloc_rn1_thread */*.a_no_fp_*
# Check the free count in a task of its own at a smaller depth, because the
# solver stalls on its counting argument at depth 5
bmc: chformal -remove */*.a_free_count
count: chformal -remove */*.a_conservation */*.a_pop_present */*.a_promise_range */*.a_queue_bound */*.a_queue_exclusive

[files]
../rtl/rks_defines.svh
../rtl/rks_assert.svh
../rtl/rks_pkg.sv
../rtl/rks_free_list.sv
../rtl/rks_free.sv
rks_free_formal.sv
