+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_alloc.sv
dv/unit/rks_alloc/tb_rks_alloc_model.sv
dv/unit/rks_alloc/tb_rks_alloc.sv
