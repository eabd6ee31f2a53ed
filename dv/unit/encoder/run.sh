#!/usr/bin/env bash
# Build the encoder testbench with Verilator and run it on fixed seeds.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${BUILD:-$root/build/unit/encoder}"
mkdir -p "$build"

rtl="$root/rtl"
verilator --binary --timing --assert --x-initial unique --x-assign unique -j 2 \
  -Wno-fatal --top-module tb_encoder -Mdir "$build/obj" -o tb_encoder \
  "$rtl/common/vae_pkg.sv" \
  "$rtl/common/vae_tmr_vote.sv" \
  "$rtl/common/vae_tmr_reg.sv" \
  "$rtl/common/vae_tag_pipe.sv" \
  "$rtl/conv/vae_conv.sv" \
  "$rtl/dense/vae_dense.sv" \
  "$here/tb_encoder.sv"

for seed in 1 2 3; do
  log="$build/seed$seed.log"
  "$build/obj/tb_encoder" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed | tee "$log"
  if ! grep -q "tb_encoder: PASSED" "$log"; then
    echo "encoder: seed $seed failed, see $log" >&2
    exit 1
  fi
done
echo "encoder: all seeds passed"
