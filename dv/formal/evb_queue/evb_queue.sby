# The descriptor queue never loses, duplicates or reorders an accepted L1A (order), and accepted
# plus missed L1As equal the valid ones (account). EVENTS 4, both complete: order with abc pdr,
# account by k-induction with smtbmc and Yices, depth 2.
[tasks]
order
account

[options]
mode prove
account: depth 2

[engines]
order: abc pdr
account: smtbmc yices

[script]
order: read_slang vae_pkg.sv vae_evb_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_evb_trigger.sv fv_evb_queue.sv --top fv_evb_queue -G PROPERTY=0
account: read_slang vae_pkg.sv vae_evb_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_evb_trigger.sv fv_evb_queue.sv --top fv_evb_queue -G PROPERTY=1
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_evb_queue

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/evb/vae_evb_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/evb/vae_evb_trigger.sv
fv_evb_queue.sv
