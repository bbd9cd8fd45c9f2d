+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_rob_pkg.sv
rtl/rks_disp_pkg.sv
rtl/rks_alloc.sv
rtl/rks_ckpt.sv
rtl/rks_ckpt_vec.sv
rtl/rks_disp.sv
rtl/rks_disp_admit.sv
rtl/rks_disp_lsq.sv
rtl/rks_disp_queue.sv
rtl/rks_exu.sv
rtl/rks_exu_alu.sv
rtl/rks_exu_branch.sv
rtl/rks_exu_div.sv
rtl/rks_exu_mul.sv
rtl/rks_free.sv
rtl/rks_free_list.sv
rtl/rks_iq.sv
rtl/rks_iq_queue.sv
rtl/rks_iq_age.sv
rtl/rks_iq_need.sv
rtl/rks_iq_pipe.sv
rtl/rks_iq_read.sv
rtl/rks_prf.sv
rtl/rks_prf_fp.sv
rtl/rks_prf_mem.sv
rtl/rks_prf_opnd.sv
rtl/rks_prf_opnd_slice.sv
rtl/rks_prf_ready.sv
rtl/rks_prf_regfile.sv
rtl/rks_prf_regfile_slice.sv
rtl/rks_regs.sv
rtl/rks_rename.sv
rtl/rks_rename_buffer.sv
rtl/rks_rename_map.sv
rtl/rks_replay.sv
rtl/rks_rob.sv
rtl/rks_rob_cmap.sv
rtl/rks_rob_commit.sv
rtl/rks_rob_csr.sv
rtl/rks_rob_retire.sv
rtl/rks_rob_entries.sv
rtl/rks_rob_trap.sv
rtl/rks_rob_walk.sv
rtl/rks_top.sv
