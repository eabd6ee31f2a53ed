[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_format.sv fv_sched_slots.sv --top fv_sched_slots
prep -top fv_sched_slots

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/sched/vae_format.sv
fv_sched_slots.sv
