# Bank swaps and settings switches happen only at crossing boundaries or while the timer is stopped.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top vae_cfg -G N_MODULES=1 -G N_LANES=7 vae_pkg.sv vae_tmr_vote.sv vae_tmr_reg.sv vae_secded_enc.sv vae_secded_dec.sv vae_cfg_pkg.sv vae_mod_settings.sv vae_swap.sv vae_wbank_empty.sv vae_apb.sv vae_cfg.sv
read_slang --top fv_bank_swap vae_pkg.sv fv_bank_swap.sv
prep -top fv_bank_swap
flatten
opt_clean

[files]
../../../rtl/common/vae_pkg.sv
../../../rtl/common/vae_tmr_vote.sv
../../../rtl/common/vae_tmr_reg.sv
../../../rtl/common/vae_secded_enc.sv
../../../rtl/common/vae_secded_dec.sv
../../../rtl/cfg/vae_cfg_pkg.sv
../../../rtl/cfg/vae_mod_settings.sv
../../../rtl/cfg/vae_swap.sv
vae_wbank_empty.sv
../../../rtl/cfg/vae_apb.sv
../../../rtl/cfg/vae_cfg.sv
fv_bank_swap.sv
