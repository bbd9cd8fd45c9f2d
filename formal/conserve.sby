# Register ownership per register by k-induction, formal build

[tasks]
free_once lemma
free_unmapped lemma
rob_once lemma
ckpt lemma
owner
joint
pdr

[options]
mode prove
~pdr: depth 3
~pdr: timeout 900
pdr: timeout 1800

[engines]
~pdr: smtbmc bitwuzla
pdr: abc pdr

[script]
# The PDR task takes the harness of owner bmc, without the per-register checker
pdr: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
~pdr: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_CHECK -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_check.sv rks_owner_formal.sv --top rks_owner_formal
prep -top rks_owner_formal
flatten
# Leave the ROB's internal checks to the simulations
chformal -remove -assert rks_owner_formal/u_rob.*
# Check one lemma alone, or every lemma with the ownership properties and
# the units' checks other than the counts
free_once: select -set keep rks_owner_formal/*.a_free_once
free_unmapped: select -set keep rks_owner_formal/*.a_free_unmapped
rob_once: select -set keep rks_owner_formal/*.a_rob_once
ckpt: select -set keep rks_owner_formal/*.a_ckpt_in_flight
owner: select -set keep rks_owner_formal/*.a_owner_one rks_owner_formal/*.a_owner_tracked
joint: select -set keep rks_owner_formal/u_own.* rks_owner_formal/u_check.* rks_owner_formal/u_free.* rks_owner_formal/u_ckpt.*
joint: select -set keep @keep */*.a_conservation */*.a_free_count */*.a_count_is_population %u %u %d
pdr: select -set keep rks_owner_formal/a_owner_* */*.a_no_double_free */*.a_restore_count */*.a_occ_underflow */*.a_pop_promised */*.a_alloc_count */*.a_alloc_order */*.a_walk_frees_held */*.a_restore_held_by_older */*.a_alloc_not_held */*.a_resolve_live */*.a_restore_squash */*.a_no_walk_on_restore */*.a_alloc_one_thread */*.a_walk_one_thread */*.a_take_available */*.a_take_free_id %u
# A lemma alone assumes what the units check of each other, the ROB
# checker's port rules and the invariants that the free and checkpoint jobs
# prove, and leaves out the other lemmas and the counts
lemma: select -set given */*.a_no_double_free */*.a_restore_count */*.a_occ_underflow */*.a_pop_promised */*.a_alloc_count */*.a_alloc_order */*.a_walk_frees_held */*.a_restore_held_by_older */*.a_alloc_not_held */*.a_resolve_live */*.a_restore_squash */*.a_no_walk_on_restore */*.a_alloc_one_thread */*.a_walk_one_thread */*.a_take_available */*.a_take_free_id
lemma: select -set given @given rks_owner_formal/u_check.* */*.a_queue_exclusive */*.a_pop_present */*.a_promise_range */*.a_queue_bound */*.a_queue_count */*.a_unpromised_* */*.a_per_thread_limit */*.a_next_id_free */*.a_restore_read %u
lemma: chformal -assert2assume @given
chformal -remove -assert rks_owner_formal/* @keep %d

[files]
rtl ../rtl
rks_rob_check.sv
rks_owner_check.sv
rks_owner_formal.sv
