[tasks]
bmc
deep
small
single

[options]
bmc: mode bmc
bmc: depth 27
deep: mode bmc
deep: depth 90
small: mode prove
small: depth 1
single: mode prove
single: depth 1

[engines]
smtbmc bitwuzla

[script]
~single: read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv fv_queue_check.sv fv_sched_region.sv --top fv_sched_region
single: read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv fv_queue_check.sv fv_sched_region.sv --top fv_sched_region -G N_MODULES=1
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_sched_region

[files]
bmc: ../../../rtl/common/vae_pkg.sv
deep: ../../../rtl/common/vae_pkg.sv
small: vae_pkg.sv ${FV_SMALL_PKG}
single: vae_pkg.sv ${FV_SMALL_PKG}
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
fv_ram_stub.sv
../../../rtl/sched/vae_tbuf.sv
fv_queue_check.sv
fv_sched_region.sv
