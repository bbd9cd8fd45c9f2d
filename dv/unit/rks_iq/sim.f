+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_iq_queue.sv
rtl/rks_iq_age.sv
rtl/rks_iq_need.sv
rtl/rks_iq_pipe.sv
rtl/rks_iq_read.sv
rtl/rks_iq.sv
dv/unit/rks_iq/tb_rks_read_arb.sv
dv/unit/rks_iq/tb_rks_iq_model.sv
dv/unit/rks_iq/tb_rks_iq_wait.sv
dv/unit/rks_iq/tb_rks_iq.sv
