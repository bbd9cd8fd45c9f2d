+incdir+rtl
rtl/rks_pkg.sv
rtl/rks_replay.sv
dv/unit/rks_replay/tb_rks_replay_model.sv
dv/unit/rks_replay/tb_rks_replay.sv
