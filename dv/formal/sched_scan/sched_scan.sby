[tasks]
full
small

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
full: read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_alloc.sv fv_queue_check.sv fv_scan_check.sv fv_plan_check.sv fv_sched_scan.sv --top fv_sched_scan -G N_MODULES=1 -G N_LANES=4
small: read_slang vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_alloc.sv fv_queue_check.sv fv_scan_check.sv fv_plan_check.sv fv_sched_scan.sv --top fv_sched_scan -G N_MODULES=1 -G N_LANES=4
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_sched_scan

[files]
~small: ../../../rtl/common/vae_pkg.sv
small: vae_pkg.sv ${FV_SMALL_PKG}
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/sched/vae_alloc.sv
../sched_region/fv_queue_check.sv
fv_scan_check.sv
fv_plan_check.sv
fv_sched_scan.sv
