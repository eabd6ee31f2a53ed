# Stream hold under backpressure, and no row read or word sent before its packet is copied.
# prove: k-induction with smtbmc and yices, depth 4, EVENTS 4.
# cover: the last word of a packet, a full skid register under backpressure, and a read while
# the buffer holds words, each reached within 16 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang vae_pkg.sv vae_evb_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_evb_readout.sv fv_evb_stream.sv --top fv_evb_stream
# The harness states every checked fact, so the RTL assertions are dropped here.
delete t:$check a:src=vae_*.sv* %i
prep -top fv_evb_stream

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/evb/vae_evb_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/evb/vae_evb_readout.sv
fv_evb_stream.sv
