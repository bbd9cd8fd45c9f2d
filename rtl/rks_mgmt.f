+incdir+rtl
+define+RKS_BUILD_MGMT
rtl/rks_pkg.sv
rtl/rks_rename.sv
rtl/rks_free.sv
rtl/rks_ckpt.sv
rtl/rks_disp.sv
rtl/rks_alloc.sv
rtl/rks_iq.sv
rtl/rks_replay.sv
rtl/rks_prf.sv
rtl/rks_exu.sv
rtl/rks_rob.sv
rtl/rks_regs.sv
rtl/rks_top.sv
