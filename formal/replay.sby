# Repeated replay of one queue entry, rks_iq with rks_replay, formal build

[tasks]
bmc
narrow
prove
cover

[options]
bmc: mode bmc
bmc: depth 24
bmc: timeout 900
narrow: mode bmc
narrow: depth 18
narrow: timeout 2400
prove: mode prove
prove: timeout 1800
cover: mode cover
cover: depth 16
cover: timeout 900

[engines]
bmc: abc bmc3
narrow: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
~narrow: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv --top rks_replay_formal
narrow: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv -G NARROW=1 --top rks_replay_formal
prep -top rks_replay_formal
flatten

[files]
rtl ../rtl
rks_replay_formal.sv
