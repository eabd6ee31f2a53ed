#!/usr/bin/env bash
# Bounded proof of the guarantee and of a full pool, depth 45 (five crossings from reset).
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_guarantee"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/run" sched_guarantee.sby > "$build/sby.log" 2>&1 || true
tail -n 3 "$build/sby.log"
grep -q "DONE (PASS" "$build/sby.log"
