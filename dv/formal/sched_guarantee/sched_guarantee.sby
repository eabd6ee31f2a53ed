[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_alloc.sv fv_sched_guarantee.sv --top fv_sched_guarantee
prep -top fv_sched_guarantee

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/sched/vae_alloc.sv
fv_sched_guarantee.sv
