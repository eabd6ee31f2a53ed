#!/usr/bin/env bash
# Builds the event store and readout testbench with Verilator for two store sizes and runs it on fixed seeds.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_evb_readout}"
SEEDS=(1 2)

mkdir -p "${BUILD}"

# The build takes most of the time, so the bench is compiled at -O1.
for events in 32 4; do
  obj="${BUILD}/obj${events}"
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique -Wno-fatal -CFLAGS -O1 \
    --top-module tb_evb_readout -GEVENTS="${events}" --Mdir "${obj}" \
    "${RTL}/common/vae_pkg.sv" \
    "${RTL}/evb/vae_evb_pkg.sv" \
    "${RTL}/common/vae_tmr_vote.sv" \
    "${RTL}/common/vae_tmr_reg.sv" \
    "${RTL}/common/vae_secded_enc.sv" \
    "${RTL}/common/vae_secded_dec.sv" \
    "${RTL}/common/vae_ram_1rw.sv" \
    "${RTL}/evb/vae_evb_store.sv" \
    "${RTL}/evb/vae_evb_readout.sv" \
    "${HERE}/tb_evb_readout.sv" > "${BUILD}/build${events}.log" 2>&1 || {
    tail -n 40 "${BUILD}/build${events}.log"
    echo "FAIL: build with EVENTS ${events}"
    exit 1
  }

  for seed in "${SEEDS[@]}"; do
    echo "EVENTS ${events}, seed ${seed}"
    "${obj}/Vtb_evb_readout" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
      | tee "${BUILD}/events${events}_seed${seed}.log"
    grep -q '^PASS' "${BUILD}/events${events}_seed${seed}.log" || {
      echo "FAIL: EVENTS ${events}, seed ${seed}"
      exit 1
    }
  done
done
