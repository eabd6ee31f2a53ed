#!/usr/bin/env bash
# Proves that the fixed lanes depend on the output settings only (k-induction, depth 4).
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_slots"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/run" sched_slots.sby > "$build/sby.log" 2>&1 || true
tail -n 3 "$build/sby.log"
grep -q "DONE (PASS" "$build/sby.log"
