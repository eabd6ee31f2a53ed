#!/usr/bin/env bash
# Builds the event buffer register unit testbench with Verilator and runs it on fixed seeds in
# two parameter sets. The build is unoptimised because compiling takes far longer than the run.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_evb_cfg}"

SOURCES=(
  "${RTL}/common/vae_pkg.sv"
  "${RTL}/evb/vae_evb_pkg.sv"
  "${RTL}/common/vae_tmr_vote.sv"
  "${RTL}/common/vae_tmr_reg.sv"
  "${RTL}/common/vae_apb_completer.sv"
  "${RTL}/common/vae_ctr_bank.sv"
  "${RTL}/common/vae_status_bank.sv"
  "${RTL}/common/vae_apply_control.sv"
  "${RTL}/evb/vae_evb_cfg_pkg.sv"
  "${RTL}/evb/vae_evb_apb.sv"
  "${RTL}/evb/vae_evb_settings.sv"
  "${RTL}/evb/vae_evb_mod_settings.sv"
  "${RTL}/evb/vae_evb_counters.sv"
  "${RTL}/evb/vae_evb_cfg.sv"
  "${HERE}/tb_evb_cfg.sv"
)

for params in "3 32 1 2" "1 4 3"; do
  read -r modules events seeds <<<"${params}"
  out="${BUILD}/m${modules}_e${events}"
  mkdir -p "${out}"
  verilator --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" \
    --x-initial unique --x-assign unique -Wno-fatal \
    -I"${HERE}" --top-module tb_evb_cfg -GN_MODULES="${modules}" -GEVENTS="${events}" \
    --Mdir "${out}/obj" "${SOURCES[@]}" > "${out}/build.log" 2>&1 || {
    tail -n 40 "${out}/build.log"
    echo "FAIL: build N_MODULES=${modules} EVENTS=${events}"
    exit 1
  }
  for seed in ${seeds}; do
    echo "N_MODULES=${modules} EVENTS=${events} seed ${seed}"
    "${out}/obj/Vtb_evb_cfg" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
      | tee "${out}/seed${seed}.log"
    grep -q '^PASS' "${out}/seed${seed}.log" || {
      echo "FAIL: N_MODULES=${modules} EVENTS=${events} seed ${seed}"
      exit 1
    }
  done
done
