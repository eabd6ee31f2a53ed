#!/usr/bin/env bash
# Builds the timer, input unit and latency ring testbench and runs it on fixed seeds.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
TB="$(cd "${HERE}/../../tb" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_evb_ring}"

FILES=(
  common/vae_pkg.sv
  evb/vae_evb_pkg.sv
  common/vae_tmr_vote.sv
  common/vae_tmr_reg.sv
  common/vae_secded_enc.sv
  common/vae_secded_dec.sv
  common/vae_ram_1rw.sv
  common/vae_timer.sv
  input/vae_aligner.sv
  evb/vae_evb_input.sv
  evb/vae_evb_ring.sv
)

# upset hooks bound into every vae_tmr_reg
TB_FILES=(
  vae_tb_pkg.sv
  vae_tb_upset.sv
)

# RUNS
# modules, seed and plusargs of each run
RUNS=(
  "3 1 +cycles=30000"
  "3 2 +cycles=30000 +max_latency=200"
  "3 3 +cycles=30000 +copy_percent=90 +reset_at=12000"
  "1 4 +cycles=20000 +max_latency=500"
)

build() {
  local modules="$1"
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique -Wno-fatal \
    --top-module tb_evb_ring -GN_MODULES="${modules}" --Mdir "${BUILD}/obj_m${modules}" \
    -MAKEFLAGS "OPT_FAST=-O1" \
    "${FILES[@]/#/${RTL}/}" "${TB_FILES[@]/#/${TB}/}" "${HERE}/tb_evb_ring.sv" > "${BUILD}/build_m${modules}.log" 2>&1 || {
    tail -n 40 "${BUILD}/build_m${modules}.log"
    echo "FAIL: build for N_MODULES=${modules}"
    exit 1
  }
}

mkdir -p "${BUILD}"
built=""
for run in "${RUNS[@]}"; do
  read -r modules seed args <<< "${run}"
  case " ${built} " in
    *" ${modules} "*) ;;
    *)
      build "${modules}"
      built="${built} ${modules}"
      ;;
  esac
  log="${BUILD}/m${modules}_seed${seed}.log"
  echo "N_MODULES=${modules} seed ${seed}"
  # shellcheck disable=SC2086
  "${BUILD}/obj_m${modules}/Vtb_evb_ring" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    ${args} | tee "${log}"
  grep -q '^PASS' "${log}" || {
    echo "FAIL: N_MODULES=${modules} seed ${seed}"
    exit 1
  }
done
