common/vae_pkg.sv
common/vae_tmr_vote.sv
common/vae_tmr_reg.sv
common/vae_tag_pipe.sv
common/vae_secded_enc.sv
common/vae_secded_dec.sv
common/vae_ram_1r1w.sv
common/vae_timer.sv
input/vae_aligner.sv
input/vae_delay_line.sv
input/vae_calib.sv
input/vae_input.sv
conv/vae_conv.sv
dense/vae_dense.sv
select/vae_select_pkg.sv
select/vae_sorter16.sv
select/vae_topn.sv
select/vae_thresh.sv
select/vae_select.sv
sched/vae_ring.sv
sched/vae_tbuf.sv
sched/vae_alloc.sv
sched/vae_format.sv
sched/vae_sched.sv
cfg/vae_cfg_pkg.sv
cfg/vae_mod_settings.sv
cfg/vae_swap.sv
cfg/vae_wbank_words.sv
cfg/vae_wbank_set.sv
cfg/vae_wbank_dense.sv
cfg/vae_wbank.sv
cfg/vae_apb.sv
cfg/vae_cfg.sv
health/vae_health.sv
vae_top.sv
