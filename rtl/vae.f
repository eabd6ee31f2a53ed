common/vae_pkg.sv
common/vae_tmr_reg.sv
common/vae_secded_enc.sv
common/vae_secded_dec.sv
common/vae_ram_1r1w.sv
common/vae_timer.sv
input/vae_input.sv
conv/vae_conv.sv
dense/vae_dense.sv
select/vae_select.sv
sched/vae_sched.sv
cfg/vae_cfg.sv
health/vae_health.sv
vae_top.sv
