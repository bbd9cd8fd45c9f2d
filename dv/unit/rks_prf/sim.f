+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_prf_regfile.sv
rtl/rks_prf_regfile_slice.sv
rtl/rks_prf_ready.sv
rtl/rks_prf_mem.sv
rtl/rks_prf_opnd.sv
rtl/rks_prf_opnd_slice.sv
rtl/rks_prf_fp.sv
rtl/rks_prf.sv
dv/unit/rks_iq/tb_rks_read_arb.sv
dv/unit/rks_prf/tb_rks_prf_model.sv
dv/unit/rks_prf/tb_rks_prf.sv
