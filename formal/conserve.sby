# Register ownership per register by k-induction, formal build

[tasks]
free_once
free_unmapped
rob_once
ckpt
owner
joint

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -D RKS_OWNER_CHECK -I rtl -y rtl --libext .sv rtl/rks_pkg.sv rtl/rks_rob_pkg.sv rks_rob_check.sv rks_owner_check.sv rks_owner_formal.sv --top rks_owner_formal
prep -top rks_owner_formal
flatten
# Check one lemma alone, or every lemma with the ownership properties
free_once: select -set keep rks_owner_formal/*.a_free_once
free_unmapped: select -set keep rks_owner_formal/*.a_free_unmapped
rob_once: select -set keep rks_owner_formal/*.a_rob_once
ckpt: select -set keep rks_owner_formal/*.a_ckpt_in_flight
owner: select -set keep rks_owner_formal/*.a_owner_one rks_owner_formal/*.a_owner_tracked
joint: select -set keep rks_owner_formal/u_own.* rks_owner_formal/u_check.* rks_owner_formal/u_free.* rks_owner_formal/u_ckpt.*
chformal -remove -assert rks_owner_formal/* @keep %d

[files]
rtl ../rtl
rks_rob_check.sv
rks_owner_check.sv
rks_owner_formal.sv
