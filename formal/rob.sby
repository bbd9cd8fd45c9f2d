# ROB commit order, releases and head progress, formal build

[tasks]
bmc
walk
cover

[options]
bmc: timeout 600
walk: timeout 600
cover: timeout 300
bmc: mode bmc
bmc: depth 8
walk: mode bmc
walk: depth 7
cover: mode cover
cover: depth 7

[engines]
bmc: abc bmc3
walk: abc bmc3
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_rob_formal.sv --top rks_rob_formal
prep -top rks_rob_formal
flatten
# Leave the ROB's own checks to the simulations, because they double the
# solver time, and check the walk frees in a task of their own
chformal -remove -assert rks_rob_formal/u_rob.*
bmc: chformal -remove -assert rks_rob_formal/u_check.g_walk* rks_rob_formal/u_check.a_walk_not_on_restore
walk: chformal -remove -assert rks_rob_formal/u_check.* rks_rob_formal/u_check.g_walk* %d rks_rob_formal/u_check.a_walk_not_on_restore %d

[files]
rtl ../rtl
rks_rob_check.sv
rks_rob_formal.sv
