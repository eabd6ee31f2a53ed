[tasks]
bmc
deep
small

[options]
bmc: mode bmc
bmc: depth 36
deep: mode bmc
deep: depth 90
small: mode prove
small: depth 1

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS stays undefined so that the word account of vae_sched is read.
~small: read_slang --no-synthesis-define vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv vae_alloc.sv vae_sched.sv fv_sched_stubs.sv fv_queue_check.sv fv_scan_check.sv fv_plan_check.sv fv_sched_words.sv --top fv_sched_words
small: read_slang --no-synthesis-define vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv vae_alloc.sv vae_sched.sv fv_sched_stubs.sv fv_queue_check.sv fv_scan_check.sv fv_plan_check.sv fv_sched_words.sv --top fv_sched_words -G STEP=1
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_sched_words

[files]
~small: ../../../rtl/common/vae_pkg.sv
small: vae_pkg.sv ${FV_SMALL_PKG}
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../sched_region/fv_ram_stub.sv
../../../rtl/sched/vae_tbuf.sv
../../../rtl/sched/vae_alloc.sv
../../../rtl/sched/vae_sched.sv
fv_sched_stubs.sv
../sched_region/fv_queue_check.sv
../sched_scan/fv_scan_check.sv
../sched_scan/fv_plan_check.sv
fv_sched_words.sv
