#!/usr/bin/env bash
# Build the input unit testbench for each module count and replay the model cases.
set -euo pipefail

HERE="$(cd "$(dirname "$0")" && pwd)"
ROOT="$(cd "$HERE/../../.." && pwd)"
BUILD="${BUILD:-$ROOT/build/unit/input}"
PYTHON="${PYTHON:-python3}"
CYCLES="${CYCLES:-20000}"

mkdir -p "$BUILD"
FILES=()
while read -r line; do
  [ -n "$line" ] && FILES+=("$ROOT/rtl/$line")
done < <(sed -n '/^common\//p; /^input\//p' "$ROOT/rtl/vae.f")

failed=0
passed=0
for modules in ${MODULES:-3 2 1}; do
  obj="$BUILD/obj_m$modules"
  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique --top-module tb_input -GN_MODULES="$modules" \
    --Mdir "$obj" -o tb_input "${FILES[@]}" "$HERE/tb_input.sv" > "$BUILD/build_m$modules.log" 2>&1 \
    || { echo "build failed for N_MODULES=$modules, see $BUILD/build_m$modules.log"; exit 1; }

  case_list="clean:1 errors:2 relock:3 full_scale:4"
  [ "$modules" = 3 ] && case_list="$case_list clean:11 errors:12 relock:13 errors:14 relock:15"
  for entry in $case_list; do
    kind="${entry%%:*}"
    seed="${entry##*:}"
    name="m${modules}_${kind}_${seed}"
    "$PYTHON" "$HERE/input_model.py" --seed "$seed" --kind "$kind" --modules "$modules" \
      --cycles "$CYCLES" --stim "$BUILD/$name.stim" --expect "$BUILD/$name.expect"
    extra=()
    [ "$kind" = errors ] && extra=(+upsets)
    if "$obj/tb_input" +verilator+rand+reset+2 +verilator+seed+"$seed" \
        +stim="$BUILD/$name.stim" +expect="$BUILD/$name.expect" "${extra[@]}" \
        > "$BUILD/$name.log" 2>&1; then
      passed=$((passed + 1))
      echo "PASS $name: $(grep -E 'cycles,' "$BUILD/$name.log")"
    else
      failed=$((failed + 1))
      echo "FAIL $name, see $BUILD/$name.log"
      tail -n 5 "$BUILD/$name.log"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
