+incdir+../tb
../tb/vae_tb_pkg.sv
vae_evb_tb_pkg.sv
../tb/vae_link_bfm.sv
../tb/vae_apb_bfm.sv
../tb/vae_tb_upset.sv
vae_evb_trigger_bfm.sv
vae_evb_rx.sv
vae_evb_tb_ram.sv
vae_evb_tb_cover.sv
vae_evb_tb.sv
