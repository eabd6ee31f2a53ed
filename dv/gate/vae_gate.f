../tb/vae_tb_pkg.sv
../tb/vae_link_bfm.sv
../tb/vae_apb_bfm.sv
../tb/vae_tb.sv
vae_gate_top.sv
