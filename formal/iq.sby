# Wait bounds, write slots and fill gap of rks_iq, formal build. The lend and
# wait tasks leave out squashes, load speculation and fill pending, so that a
# counterexample is short to read.

[tasks]
bmc
lend
wait
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
bmc: timeout 1200
lend: mode bmc
lend: depth 10
lend: timeout 1200
wait: mode bmc
wait: depth 18
wait: timeout 2400
prove: mode prove
prove: timeout 600
cover: mode cover
cover: depth 12
cover: timeout 900

[engines]
bmc: abc bmc3
lend: abc bmc3
wait: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv --top rks_iq_formal
prove: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv --top rks_iq_formal
cover: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv --top rks_iq_formal
lend: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv -G QUIET=1 --top rks_iq_formal
wait: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv -G QUIET=1 --top rks_iq_formal
prep -top rks_iq_formal
flatten
select -set lend rks_iq_formal/a_alu_lend_run rks_iq_formal/a_alu2_lend_once
select -set wait rks_iq_formal/a_ready_wait_*
select -set proved rks_iq_formal/a_fill_gap
bmc: chformal -remove @lend @wait @proved
lend: chformal -remove -assert rks_iq_formal/a_* @lend %d
wait: chformal -remove -assert rks_iq_formal/a_* @wait %d
prove: chformal -remove -assert rks_iq_formal/a_* @proved %d

[files]
rtl ../rtl
rks_iq_formal.sv
