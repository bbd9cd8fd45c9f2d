+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_disp_pkg.sv
rtl/rks_disp_admit.sv
rtl/rks_disp_lsq.sv
rtl/rks_disp_queue.sv
rtl/rks_disp.sv
dv/unit/rks_disp/tb_rks_disp_model.sv
dv/unit/rks_disp/tb_rks_disp.sv
