#!/usr/bin/env bash
# Complete proof (k-induction) that threshold words are conserved and every drop is counted, with four descriptor slots, and a bounded proof with sixteen, depth 36 (four crossings), or 90 (one record lifetime) with FORMAL_TASK=deep.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_words"
mkdir -p "$build"
cd "$here"

export FV_SMALL_PKG="$build/vae_pkg_small.sv"
../small_pkg.sh "$FV_SMALL_PKG"

if [ "${FORMAL_TASK:-}" = deep ]; then tasks="deep"; else tasks="small bmc"; fi
status=0
for task in $tasks; do
  TMPDIR=/tmp sby -f -d "$build/$task" sched_words.sby "$task" > "$build/$task.log" 2>&1 || true
  tail -n 3 "$build/$task.log"
  grep -q "DONE (PASS" "$build/$task.log" || status=1
done
exit $status
