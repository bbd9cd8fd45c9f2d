+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_regs.sv
dv/unit/rks_regs/tb_rks_regs.sv
