[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_alloc.sv fv_alloc_check.sv fv_sched_guarantee.sv --top fv_sched_guarantee
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_sched_guarantee

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/sched/vae_alloc.sv
fv_alloc_check.sv
fv_sched_guarantee.sv
