+incdir+.
vae_tb_pkg.sv
vae_link_bfm.sv
vae_apb_bfm.sv
vae_tb_upset.sv
vae_tb_cover.sv
vae_tb.sv
