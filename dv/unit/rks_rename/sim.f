+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_rename_buffer.sv
rtl/rks_rename_map.sv
rtl/rks_rename.sv
dv/unit/rks_rename/tb_rks_rename_model.sv
dv/unit/rks_rename/tb_rks_rename.sv
