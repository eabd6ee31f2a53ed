# Row writes, cut marks and the reads of the latest copy on the ring ports, with two modules.
# k-induction with smtbmc and yices, depth 24.
[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang --top fv_evb_ring_row vae_pkg.sv vae_evb_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_secded_enc.sv vae_secded_dec_stub.sv vae_ram_1rw_stub.sv vae_evb_ring.sv fv_evb_ring_row.sv
setundef -undriven -anyseq
setundef -anyseq
prep -top fv_evb_ring_row
flatten
opt_clean

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/evb/vae_evb_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/common/vae_secded_enc.sv
vae_secded_dec_stub.sv
vae_ram_1rw_stub.sv
../../../rtl/evb/vae_evb_ring.sv
fv_evb_ring_row.sv
