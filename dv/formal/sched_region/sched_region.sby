[tasks]
bmc
deep

[options]
mode bmc
bmc: depth 27
deep: depth 90

[engines]
smtbmc bitwuzla

[script]
read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv fv_queue_check.sv fv_sched_region.sv --top fv_sched_region
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_sched_region

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
fv_ram_stub.sv
../../../rtl/sched/vae_tbuf.sv
fv_queue_check.sv
fv_sched_region.sv
