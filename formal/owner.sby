# Register ownership across rks_rob, rks_free and rks_ckpt, formal build

[tasks]
bmc plain
deep
cover plain
reuse_1 reuse
reuse_2 reuse
reuse_3 reuse
reuse_4 reuse
reuse_5 reuse
witness_1 witness
witness_2 witness
witness_3 witness
witness_4 witness

[options]
bmc: mode bmc
bmc: depth 7
bmc: timeout 900
deep: mode bmc
deep: depth 8
deep: timeout 3600
cover: mode cover
cover: depth 7
cover: timeout 600
reuse: mode cover
reuse: depth 16
reuse: skip 15
reuse: timeout 1800
# Write no waveform for the reuse points, because reading every signal of
# every step back from the solver takes minutes a trace
reuse: vcd off
reuse_1: smtc reuse_1.smtc
reuse_2: smtc reuse_2.smtc
reuse_3: smtc reuse_3.smtc
reuse_4: smtc reuse_4.smtc
reuse_5: smtc reuse_5.smtc
# A witness task ends in a failure of a_not_reused, whose trace is the
# witness, and runs by hand only
witness: mode bmc
witness: depth 16
witness: expect fail
witness: timeout 3600

[engines]
bmc: smtbmc bitwuzla
deep: smtbmc bitwuzla
cover: smtbmc yices
reuse: smtbmc yices
# Start at the last step, because the reuse marks stay set
witness: abc bmc3 -S 15

[script]
plain: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
deep: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_CHECK -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_check.sv rks_owner_formal.sv --top rks_owner_formal
# Each reuse task takes the points that its guide reaches
reuse_1: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_POINTS=48'h2ac000033333 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
reuse_2: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_POINTS=48'hd03ffff80000 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
reuse_3: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_POINTS=48'h00000004cccc -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
reuse_4: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_POINTS=48'h010000000000 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
reuse_5: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_POINTS=48'h040000000000 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
# Each witness task asks for a reuse of a register that no earlier guide reaches
witness_1: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_WITNESS=48'h000000000001 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
witness_2: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_WITNESS=48'h000000080000 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
witness_3: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_WITNESS=48'hd5000004cccc -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
witness_4: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_REUSE -D RKS_REUSE_WITNESS=48'h040000000000 -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_formal.sv --top rks_owner_formal
prep -top rks_owner_formal
flatten
# Leave the units' own internal checks to the other jobs and the simulations
chformal -remove -assert rks_owner_formal/u_rob.* rks_owner_formal/u_check.*
# Check what each unit assumes of the others, and leave the rest of their
# checks to their own jobs
select -set cross */*.a_no_double_free */*.a_restore_count */*.a_occ_underflow */*.a_pop_promised */*.a_alloc_count */*.a_alloc_order */*.a_walk_frees_held */*.a_restore_held_by_older */*.a_alloc_not_held */*.a_resolve_live */*.a_restore_squash */*.a_no_walk_on_restore */*.a_alloc_one_thread */*.a_walk_one_thread */*.a_take_available */*.a_take_free_id
chformal -remove -assert rks_owner_formal/u_free.* rks_owner_formal/u_ckpt.* %u @cross %d
# Leave the cross-unit checks out of the witness search
witness: chformal -remove -assert rks_owner_formal/u_*

[files]
rtl ../rtl
rks_rob_check.sv
rks_owner_check.sv
rks_owner_formal.sv
reuse_1.smtc
reuse_2.smtc
reuse_3.smtc
reuse_4.smtc
reuse_5.smtc
