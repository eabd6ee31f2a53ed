#!/usr/bin/env bash
# Runs the upset-injection testbench of the triplicated register and checks that synthesis keeps
# all three copies.
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
RTL="$(cd "${HERE}/../../../rtl" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_unit_tmr}"
SEEDS=(1 2 3)
WIDTHS=(1 8 13)

mkdir -p "${BUILD}"

# copies kept by synthesis
for width in "${WIDTHS[@]}"; do
  flops=$((3 * width))
  TMPDIR=/tmp yosys -q -l "${BUILD}/synth${width}.log" -p "
    read_slang --ignore-assertions ${RTL}/common/vae_tmr_vote.sv ${RTL}/common/vae_tmr_reg.sv \
      --top vae_tmr_reg -GWIDTH=${width};
    synth -flatten -top vae_tmr_reg;
    select -assert-count ${flops} t:\$_*DFF*" > /dev/null 2>&1 || {
    tail -n 20 "${BUILD}/synth${width}.log"
    echo "FAIL: synthesis of WIDTH ${width} does not keep ${flops} flops"
    exit 1
  }
  echo "synthesis keeps ${flops} flops for WIDTH ${width}"
done

verilator --binary --timing --assert -j 2 \
  --x-initial unique --x-assign unique -Wno-fatal \
  --top-module tb_tmr --Mdir "${BUILD}/obj" \
  "${RTL}/common/vae_tmr_vote.sv" \
  "${RTL}/common/vae_tmr_reg.sv" \
  "${HERE}/tb_tmr.sv" > "${BUILD}/build.log" 2>&1 || {
  tail -n 40 "${BUILD}/build.log"
  echo "FAIL: build"
  exit 1
}

for seed in "${SEEDS[@]}"; do
  echo "seed ${seed}"
  "${BUILD}/obj/Vtb_tmr" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    | tee "${BUILD}/seed${seed}.log"
  grep -q '^PASS' "${BUILD}/seed${seed}.log" || {
    echo "FAIL: seed ${seed}"
    exit 1
  }
done
