[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv fv_sched_region.sv --top fv_sched_region
prep -top fv_sched_region

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
fv_ram_stub.sv
../../../rtl/sched/vae_tbuf.sv
fv_sched_region.sv
