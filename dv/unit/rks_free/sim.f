+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_free_list.sv
rtl/rks_free.sv
dv/unit/rks_free/tb_rks_free_model.sv
dv/unit/rks_free/tb_rks_free.sv
formal/rks_free_list_check.sv
formal/rks_free_bind.sv
