#!/usr/bin/env bash
# Complete proof that the scan picks the first ready records in queue order with enough words, and that the send list follows the fetched records, with sixteen and with four descriptor slots.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_scan"
mkdir -p "$build"
cd "$here"

export FV_SMALL_PKG="$build/vae_pkg_small.sv"
../small_pkg.sh "$FV_SMALL_PKG"

status=0
for task in full small; do
  TMPDIR=/tmp sby -f -d "$build/$task" sched_scan.sby "$task" > "$build/$task.log" 2>&1 || true
  tail -n 3 "$build/$task.log"
  grep -q "DONE (PASS" "$build/$task.log" || status=1
done
exit $status
