#!/usr/bin/env bash
# Builds the health monitor testbench with Verilator and runs it on fixed seeds.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_health}"
SEEDS=(1 2 3)

mkdir -p "${BUILD}"

verilator --binary --timing --assert -j 2 \
  --x-initial unique --x-assign unique -Wno-fatal \
  --top-module tb_health --Mdir "${BUILD}/obj" \
  "${RTL}/common/vae_pkg.sv" \
  "${RTL}/common/vae_tmr_vote.sv" \
  "${RTL}/common/vae_tmr_reg.sv" \
  "${RTL}/health/vae_health.sv" \
  "${HERE}/tb_health.sv" > "${BUILD}/build.log" 2>&1 || {
  tail -n 40 "${BUILD}/build.log"
  echo "FAIL: build"
  exit 1
}

for seed in "${SEEDS[@]}"; do
  echo "seed ${seed}"
  "${BUILD}/obj/Vtb_health" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    | tee "${BUILD}/seed${seed}.log"
  grep -q '^PASS' "${BUILD}/seed${seed}.log" || {
    echo "FAIL: seed ${seed}"
    exit 1
  }
done
