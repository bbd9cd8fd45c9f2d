# Rename progress bound of rks_disp with rks_alloc, formal build. The short
# task limits the programmed window to the reset window of 16 cycles, so its
# bound is 84 cycles.

[tasks]
bmc
short
cover

[options]
bmc: timeout 2400
short: timeout 1200
cover: timeout 300
bmc: mode bmc
bmc: depth 136
short: mode bmc
short: depth 88
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
short: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_disp_pkg.sv rks_disp_admit.sv rks_disp_lsq.sv rks_disp_queue.sv rks_disp.sv rks_alloc.sv rks_progress_check.sv rks_progress_formal.sv --top rks_progress_formal
cover: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_disp_pkg.sv rks_disp_admit.sv rks_disp_lsq.sv rks_disp_queue.sv rks_disp.sv rks_alloc.sv rks_progress_check.sv rks_progress_formal.sv --top rks_progress_formal
short: read_slang -U SYNTHESIS -D RKS_SBY -D RKS_BUILD_FORMAL -I . rks_pkg.sv rks_disp_pkg.sv rks_disp_admit.sv rks_disp_lsq.sv rks_disp_queue.sv rks_disp.sv rks_alloc.sv rks_progress_check.sv rks_progress_formal.sv -G WINDOW_LIMIT=16 --top rks_progress_formal
prep -top rks_progress_formal
flatten
# Assume the units' input checks, which state what their neighbors guarantee
chformal -assert2assume */*.a_counter_range */*.a_pointer_range */*.a_occupancy_pool */*.a_window_range

[files]
../rtl/rks_defines.svh
../rtl/rks_assert.svh
../rtl/rks_pkg.sv
../rtl/rks_disp_pkg.sv
../rtl/rks_disp_admit.sv
../rtl/rks_disp_lsq.sv
../rtl/rks_disp_queue.sv
../rtl/rks_disp.sv
../rtl/rks_alloc.sv
rks_progress_check.sv
rks_progress_formal.sv
