# Repeated replay of one queue entry, rks_iq with rks_replay, formal build

[tasks]
bmc wide
narrow slim
prove wide
narrow_prove slim
cover wide

[options]
bmc: mode bmc
bmc: depth 12
bmc: timeout 900
narrow: mode bmc
narrow: depth 14
narrow: timeout 2400
prove: mode prove
prove: timeout 1800
narrow_prove: mode prove
narrow_prove: timeout 1800
cover: mode cover
cover: depth 16
cover: timeout 900

[engines]
bmc: abc bmc3
narrow: abc bmc3
prove: abc pdr
narrow_prove: abc pdr
cover: smtbmc yices

[script]
wide: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv --top rks_replay_formal
slim: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv -G NARROW=1 --top rks_replay_formal
prep -top rks_replay_formal
flatten

[files]
rtl ../rtl
rks_replay_formal.sv
