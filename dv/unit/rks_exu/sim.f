+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_exu_alu.sv
rtl/rks_exu_branch.sv
rtl/rks_exu_mul.sv
rtl/rks_exu_div.sv
rtl/rks_exu.sv
dv/unit/rks_exu/tb_rks_exu_model.sv
dv/unit/rks_exu/tb_rks_exu.sv
