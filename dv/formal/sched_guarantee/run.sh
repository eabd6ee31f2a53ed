#!/usr/bin/env bash
# Complete proof of the guarantee and of a full pool (k-induction), and covers that show the checked states are reached.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_guarantee"
mkdir -p "$build"
cd "$here"
status=0
for task in prove cover; do
  TMPDIR=/tmp sby -f -d "$build/$task" sched_guarantee.sby "$task" > "$build/$task.log" 2>&1 || true
  tail -n 3 "$build/$task.log"
  grep -q "DONE (PASS" "$build/$task.log" || status=1
done
exit $status
