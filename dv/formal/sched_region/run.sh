#!/usr/bin/env bash
# Bounded proof that buffer pointers and writes stay inside their module's region, depth 27 (three crossings), or 90 (one record lifetime) with FORMAL_TASK=deep.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_region"
task="${FORMAL_TASK:-bmc}"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/$task" sched_region.sby "$task" > "$build/$task.log" 2>&1 || true
tail -n 3 "$build/$task.log"
grep -q "DONE (PASS" "$build/$task.log"
