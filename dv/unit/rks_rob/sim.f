+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_rob_pkg.sv
rtl/rks_rob_csr.sv
rtl/rks_rob_cmap.sv
rtl/rks_rob_commit.sv
rtl/rks_rob_walk.sv
rtl/rks_rob_retire.sv
rtl/rks_rob_trap.sv
rtl/rks_rob_entries.sv
rtl/rks_rob.sv
dv/unit/rks_rob/tb_rks_rob.sv
formal/rks_rob_check.sv
formal/rks_rob_bind.sv
