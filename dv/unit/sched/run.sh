#!/usr/bin/env bash
# Builds the scheduler unit testbench for several sizes and compares every crossing with the model.
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
rtl="$(cd "$here/../../../rtl" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_unit_sched}"
mkdir -p "$build"

sources=(
  "$rtl/common/vae_pkg.sv"
  "$rtl/common/vae_tmr_vote.sv"
  "$rtl/common/vae_tmr_reg.sv"
  "$rtl/common/vae_ram_1r1w.sv"
  "$rtl/sched/vae_ring.sv"
  "$rtl/sched/vae_tbuf.sv"
  "$rtl/sched/vae_alloc.sv"
  "$rtl/sched/vae_format.sv"
  "$rtl/sched/vae_sched.sv"
  "$here/tb_sched.sv"
)

passed=0
failed=0

run_case() {
  local modules=$1 lanes=$2 case=$3 seed=$4
  local obj="$build/obj_${modules}_${lanes}"
  local label="${case}_m${modules}_l${lanes}_s${seed}"
  if [ ! -x "$obj/Vtb_sched" ] || [ -n "$(find "${sources[@]}" -newer "$obj/Vtb_sched")" ]; then
    verilator --binary --timing --assert -j 2 --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 --top-module tb_sched \
      -GN_MODULES="$modules" -GN_LANES="$lanes" --Mdir "$obj" "${sources[@]}" \
      > "$obj.build.log" 2>&1 || { echo "$label: build failed, see $obj.build.log"; failed=$((failed + 1)); return; }
  fi
  python3 "$here/model.py" --case "$case" --modules "$modules" --lanes "$lanes" --seed "$seed" \
    --stim "$build/$label.stim" --expect "$build/$label.exp"
  local plusargs=()
  if [ "$case" = gap ]; then plusargs=(+require_extra); fi
  if ! "$obj/Vtb_sched" +verilator+rand+reset+2 +stim="$build/$label.stim" \
      +out="$build/$label.out" "${plusargs[@]}" > "$build/$label.log" 2>&1; then
    echo "$label: simulation failed, see $build/$label.log"
    failed=$((failed + 1))
    return
  fi
  if grep -q "%Error\|Assertion failed" "$build/$label.log"; then
    grep -m 5 "%Error\|Assertion failed" "$build/$label.log"
    echo "$label: errors in the simulation log"
    failed=$((failed + 1))
    return
  fi
  local extra=()
  if [ "$case" = drr ]; then extra=("$modules"); fi
  if python3 "$here/compare.py" "$build/$label.exp" "$build/$label.out" "$label" "${extra[@]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

run_case 3 7 directed 1
run_case 3 7 random 1
run_case 3 7 random 2
run_case 3 7 descriptors 1
run_case 3 8 gap 1
run_case 3 8 drr 1
run_case 3 8 deficit 1
run_case 3 8 directed 1
run_case 3 8 random 3
run_case 2 5 directed 1
run_case 2 5 random 4
run_case 2 5 gap 2
run_case 1 4 directed 1
run_case 1 4 random 5
run_case 3 7 decrease 1
run_case 3 7 decrease_mode 1
run_case 3 7 decrease_replace 1
run_case 3 7 decrease_flush 1
run_case 3 7 decrease_flush 2
run_case 2 5 decrease 1
run_case 1 4 decrease_replace 1

echo "sched: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
