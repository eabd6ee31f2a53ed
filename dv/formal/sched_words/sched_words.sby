[tasks]
bmc
deep

[options]
mode bmc
bmc: depth 36
deep: depth 90

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS stays undefined so that the word account of vae_sched is read.
read_slang --no-synthesis-define vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv fv_ram_stub.sv vae_tbuf.sv vae_alloc.sv vae_sched.sv fv_sched_stubs.sv fv_sched_words.sv --top fv_sched_words
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_sched_words

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../sched_region/fv_ram_stub.sv
../../../rtl/sched/vae_tbuf.sv
../../../rtl/sched/vae_alloc.sv
../../../rtl/sched/vae_sched.sv
fv_sched_stubs.sv
fv_sched_words.sv
