#!/usr/bin/env bash
# Builds the event buffer trigger testbench for two store sizes and runs each on fixed seeds.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_evb_trigger}"
SIZES=(4 32)
SEEDS=(1 2)

mkdir -p "${BUILD}"

for events in "${SIZES[@]}"; do
  obj="${BUILD}/obj_${events}"
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique -Wno-fatal \
    --top-module tb_evb_trigger -GEVENTS="${events}" --Mdir "${obj}" \
    "${RTL}/common/vae_pkg.sv" \
    "${RTL}/evb/vae_evb_pkg.sv" \
    "${RTL}/common/vae_tmr_vote.sv" \
    "${RTL}/common/vae_tmr_reg.sv" \
    "${RTL}/common/vae_timer.sv" \
    "${RTL}/evb/vae_evb_trigger.sv" \
    "${HERE}/tb_evb_trigger.sv" > "${obj}.build.log" 2>&1 || {
    tail -n 40 "${obj}.build.log"
    echo "FAIL: build with EVENTS ${events}"
    exit 1
  }

  for seed in "${SEEDS[@]}"; do
    echo "EVENTS ${events}, seed ${seed}"
    log="${BUILD}/events${events}_seed${seed}.log"
    "${obj}/Vtb_evb_trigger" +verilator+rand+reset+2 "+verilator+seed+${seed}" | tee "${log}"
    if grep -q 'Assertion failed\|%Error' "${log}" || ! grep -q '^PASS' "${log}"; then
      echo "FAIL: EVENTS ${events}, seed ${seed}"
      exit 1
    fi
  done
done
echo "PASS"
