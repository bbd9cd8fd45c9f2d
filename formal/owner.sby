# Register ownership across rks_rob, rks_free and rks_ckpt, formal build

[tasks]
bmc plain
deep
cover plain
reuse

[options]
bmc: mode bmc
bmc: depth 7
bmc: timeout 900
deep: mode bmc
deep: depth 17
deep: timeout 28800
cover: mode cover
cover: depth 7
cover: timeout 600
reuse: mode cover
reuse: depth 24
reuse: skip 16
reuse: timeout 28800
# Write no waveform for the reuse points, because reading every signal of
# every step back from Bitwuzla takes minutes a trace
reuse: vcd off

[engines]
bmc: smtbmc bitwuzla
deep: smtbmc bitwuzla
cover: smtbmc yices
reuse: smtbmc bitwuzla

[script]
plain: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
deep: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_CHECK -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_check.sv rks_owner_formal.sv --top rks_owner_formal
reuse: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
prep -top rks_owner_formal
flatten
# Leave the units' own internal checks to the other jobs and the simulations
chformal -remove -assert rks_owner_formal/u_rob.* rks_owner_formal/u_check.*
# Check what each unit assumes of the others, and leave the rest of their
# checks to their own jobs
select -set cross */*.a_no_double_free */*.a_restore_count */*.a_occ_underflow */*.a_pop_promised */*.a_alloc_count */*.a_alloc_order */*.a_walk_frees_held */*.a_restore_held_by_older */*.a_alloc_not_held */*.a_resolve_live */*.a_restore_squash */*.a_no_walk_on_restore */*.a_alloc_one_thread */*.a_walk_one_thread */*.a_take_available */*.a_take_free_id
chformal -remove -assert rks_owner_formal/u_free.* rks_owner_formal/u_ckpt.* %u @cross %d

[files]
rtl ../rtl
rks_rob_check.sv
rks_owner_check.sv
rks_owner_formal.sv
