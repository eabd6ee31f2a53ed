[gold]
read_slang gold/common/vae_pkg.sv gold/common/vae_tmr_vote.sv gold/common/vae_tmr_reg.sv gold/sched/vae_alloc.sv --ignore-assertions --top vae_alloc
prep -top vae_alloc
flatten

[gate]
read_slang gate/common/vae_pkg.sv gate/common/vae_tmr_vote.sv gate/common/vae_tmr_reg.sv gate/sched/vae_alloc.sv --ignore-assertions --top vae_alloc
prep -top vae_alloc
flatten

# one partition a signal instead of one a bit
[partition *]
merge /(.*)/ \1

[strategy pdr]
use sby
engine abc pdr
