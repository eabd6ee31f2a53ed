#!/usr/bin/env bash
# Builds and runs the configuration unit testbench in two parameter sets.
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
rtl="$(cd "${here}/../../../rtl" && pwd)"
build="${BUILD_DIR:-${here}/../../../build/unit/cfg}"

sources=(
  "${rtl}/common/vae_pkg.sv"
  "${rtl}/common/vae_tmr_vote.sv"
  "${rtl}/common/vae_tmr_reg.sv"
  "${rtl}/common/vae_secded_enc.sv"
  "${rtl}/common/vae_secded_dec.sv"
  "${rtl}/cfg/vae_cfg_pkg.sv"
  "${rtl}/cfg/vae_mod_settings.sv"
  "${rtl}/cfg/vae_swap.sv"
  "${rtl}/cfg/vae_wbank_words.sv"
  "${rtl}/cfg/vae_wbank_set.sv"
  "${rtl}/cfg/vae_wbank_dense.sv"
  "${rtl}/cfg/vae_wbank.sv"
  "${rtl}/cfg/vae_apb.sv"
  "${rtl}/cfg/vae_cfg.sv"
  "${here}/tb_cfg.sv"
)

for params in "3 7" "2 4"; do
  read -r modules lanes <<<"${params}"
  out="${build}/m${modules}_l${lanes}"
  mkdir -p "${out}"
  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    -I"${here}" --top-module tb_cfg -GN_MODULES="${modules}" -GN_LANES="${lanes}" \
    --Mdir "${out}" -o tb_cfg "${sources[@]}" >"${out}/build.log" 2>&1 \
    || { cat "${out}/build.log"; exit 1; }
  "${out}/tb_cfg" +verilator+rand+reset+2 | tee "${out}/run.log"
  grep -q '^PASSED' "${out}/run.log"
done
