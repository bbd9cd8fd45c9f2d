+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_ckpt_vec.sv
rtl/rks_ckpt.sv
dv/unit/rks_ckpt/tb_rks_ckpt_model.sv
dv/unit/rks_ckpt/tb_rks_ckpt.sv
formal/rks_ckpt_check.sv
formal/rks_ckpt_bind.sv
