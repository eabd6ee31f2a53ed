[gold]
read_slang gold/common/vae_pkg.sv gold/common/vae_tmr_vote.sv gold/common/vae_tmr_reg.sv gold/cfg/vae_cfg_pkg.sv gold/cfg/vae_apb.sv --ignore-assertions --top vae_apb
prep -top vae_apb
flatten

[gate]
read_slang gate/common/vae_pkg.sv gate/common/vae_tmr_vote.sv gate/common/vae_tmr_reg.sv gate/cfg/vae_cfg_pkg.sv gate/cfg/vae_apb.sv --ignore-assertions --top vae_apb
prep -top vae_apb
flatten

[strategy sat]
use sat
depth 10
