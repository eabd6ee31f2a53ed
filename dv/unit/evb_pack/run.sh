#!/usr/bin/env bash
# Builds the pack testbench for each module count and compares its store writes with the model.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
TB="$(cd "${HERE}/../../tb" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_evb_pack}"
PYTHON="${PYTHON:-python3}"

SOURCES=(
  "${RTL}/common/vae_pkg.sv"
  "${RTL}/evb/vae_evb_pkg.sv"
  "${RTL}/common/vae_tmr_vote.sv"
  "${RTL}/common/vae_tmr_reg.sv"
  "${RTL}/evb/vae_evb_zs.sv"
  "${RTL}/evb/vae_evb_crc.sv"
  "${RTL}/evb/vae_evb_pack.sv"
  "${TB}/vae_tb_pkg.sv"
  "${TB}/vae_tb_upset.sv"
  "${HERE}/tb_evb_pack.sv"
)

mkdir -p "${BUILD}"
passed=0
failed=0

build() {
  local modules=$1
  local obj="${BUILD}/obj_m${modules}"
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 -fno-inline \
    --top-module tb_evb_pack -GN_MODULES="${modules}" --Mdir "${obj}" \
    "${SOURCES[@]}" > "${obj}.build.log" 2>&1 || {
    tail -n 40 "${obj}.build.log"
    echo "FAIL: build with ${modules} modules"
    exit 1
  }
}

run_case() {
  local modules=$1 case=$2 seed=$3 upsets=$4
  local label="${case}_m${modules}_s${seed}"
  if [ "${upsets}" -gt 0 ]; then label="${label}_upsets"; fi
  "${PYTHON}" "${HERE}/model.py" --case "${case}" --seed "${seed}" --modules "${modules}" \
    --stim "${BUILD}/${label}.stim" --expect "${BUILD}/${label}.exp"
  if "${BUILD}/obj_m${modules}/Vtb_evb_pack" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
      "+stim=${BUILD}/${label}.stim" "+expect=${BUILD}/${label}.exp" "+upsets=${upsets}" \
      > "${BUILD}/${label}.log" 2>&1 \
      && grep -q '^PASS' "${BUILD}/${label}.log" \
      && ! grep -q '%Error\|Assertion failed' "${BUILD}/${label}.log"; then
    echo "${label}: $(grep 'events,' "${BUILD}/${label}.log")"
    passed=$((passed + 1))
  else
    grep -m 8 'cycle\|%Error\|Assertion\|FAIL\|word' "${BUILD}/${label}.log" || true
    echo "${label}: FAIL, see ${BUILD}/${label}.log"
    failed=$((failed + 1))
  fi
}

build 3
build 2
build 1

run_case 3 random 1 0
run_case 3 random 2 0
run_case 3 full 1 0
run_case 3 cut 1 0
run_case 3 cut 2 0
run_case 3 modes 1 0
run_case 3 close 1 0
run_case 3 random 3 8
run_case 3 full 2 2
run_case 3 close 2 4
run_case 3 slots 1 0
run_case 3 slots 2 4
run_case 2 random 6 0
run_case 2 cut 4 0
run_case 2 close 4 0
run_case 2 slots 3 0
run_case 1 random 4 0
run_case 1 modes 2 0
run_case 1 cut 3 0
run_case 1 close 3 0
run_case 1 slots 4 0
run_case 1 random 5 6

echo "evb_pack: ${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
