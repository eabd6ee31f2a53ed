common/vae_pkg.sv
evb/vae_evb_pkg.sv
evb/vae_evb_cfg_pkg.sv
common/vae_tmr_vote.sv
common/vae_tmr_reg.sv
common/vae_secded_enc.sv
common/vae_secded_dec.sv
common/vae_ram_1rw.sv
common/vae_timer.sv
common/vae_apb_completer.sv
common/vae_ctr_bank.sv
common/vae_status_bank.sv
common/vae_apply_control.sv
input/vae_aligner.sv
evb/vae_evb_input.sv
evb/vae_evb_ring.sv
evb/vae_evb_trigger.sv
evb/vae_evb_zs.sv
evb/vae_evb_crc.sv
evb/vae_evb_pack.sv
evb/vae_evb_store.sv
evb/vae_evb_readout.sv
evb/vae_evb_apb.sv
evb/vae_evb_settings.sv
evb/vae_evb_mod_settings.sv
evb/vae_evb_counters.sv
evb/vae_evb_cfg.sv
evb/vae_evb_top.sv
