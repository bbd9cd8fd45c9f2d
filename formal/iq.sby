# Wait bounds, write slots and fill gap of rks_iq, formal build. The quiet
# tasks leave out squashes, load speculation and fill pending, so that a
# counterexample is short to read. The short and mul tasks check one bound
# each, so that a failure of another bound does not hide them.

[tasks]
bmc full
prove full
cover full
lend quiet
wait quiet
short quiet
mul quiet

[options]
bmc: mode bmc
bmc: depth 6
bmc: timeout 1200
prove: mode prove
prove: timeout 600
cover: mode cover
cover: depth 10
cover: timeout 900
lend: mode bmc
lend: depth 10
lend: timeout 1200
wait: mode bmc
wait: depth 18
wait: timeout 2400
short: mode bmc
short: depth 16
short: timeout 2400
mul: mode bmc
mul: depth 24
mul: timeout 2400

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices
lend: abc bmc3
wait: abc bmc3
short: abc bmc3
mul: abc bmc3

[script]
full: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv --top rks_iq_formal
quiet: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_iq_formal.sv -G QUIET=1 --top rks_iq_formal
prep -top rks_iq_formal
flatten
select -set lend rks_iq_formal/a_alu_lend_run rks_iq_formal/a_alu2_lend_once
select -set wait rks_iq_formal/a_ready_wait_*
select -set proved rks_iq_formal/a_fill_gap
bmc: chformal -remove @lend @wait @proved
prove: chformal -remove -assert rks_iq_formal/a_* @proved %d
lend: chformal -remove -assert rks_iq_formal/a_* @lend %d
wait: chformal -remove -assert rks_iq_formal/a_* @wait %d
short: chformal -remove -assert rks_iq_formal/a_* rks_iq_formal/a_ready_wait_short %d
mul: chformal -remove -assert rks_iq_formal/a_* rks_iq_formal/a_ready_wait_mul %d

[files]
rtl ../rtl
rks_iq_formal.sv
