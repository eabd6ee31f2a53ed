# The voter masks any single corrupted copy, and the register follows its loads.
# k-induction with smtbmc and yices, depth 4.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top tmr_voter_formal vae_tmr_vote.sv vae_tmr_reg.sv tmr_voter_formal.sv
prep -top tmr_voter_formal

[files]
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
tmr_voter_formal.sv
