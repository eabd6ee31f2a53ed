#!/usr/bin/env bash
# Complete proof (k-induction) that buffer pointers and writes stay inside their module's region, with four descriptor slots and one or two modules, and a bounded proof with sixteen slots, depth 27 (three crossings), or 90 (one record lifetime) with FORMAL_TASK=deep.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_region"
mkdir -p "$build"
cd "$here"

export FV_SMALL_PKG="$build/vae_pkg_small.sv"
../small_pkg.sh "$FV_SMALL_PKG"

if [ "${FORMAL_TASK:-}" = deep ]; then tasks="deep"; else tasks="small single bmc"; fi
status=0
for task in $tasks; do
  TMPDIR=/tmp sby -f -d "$build/$task" sched_region.sby "$task" > "$build/$task.log" 2>&1 || true
  tail -n 3 "$build/$task.log"
  grep -q "DONE (PASS" "$build/$task.log" || status=1
done
exit $status
