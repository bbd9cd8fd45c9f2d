# Replay rule of rks_iq with rks_replay, formal build

[tasks]
bmc slim
cover slim
dataflow slim_flow
wide wide

[options]
bmc: mode bmc
bmc: depth 14
bmc: timeout 900
cover: mode cover
cover: depth 13
cover: skip 12
cover: timeout 900
dataflow: mode bmc
dataflow: depth 13
dataflow: timeout 28800
wide: mode bmc
wide: depth 14
wide: timeout 3600

[engines]
bmc: abc bmc3
cover: smtbmc boolector
dataflow: abc bmc3
wide: abc bmc3

[script]
slim: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv -G NARROW=1 --top rks_replay_formal
slim_flow: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv -G NARROW=1 -G DATAFLOW=1 --top rks_replay_formal
wide: read_slang -D RKS_BUILD_FORMAL -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rks_replay_formal.sv --top rks_replay_formal
prep -top rks_replay_formal
flatten

[files]
rtl ../rtl
rks_replay_formal.sv
