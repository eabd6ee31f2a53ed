#!/usr/bin/env bash
# Bounded proof that buffer pointers and writes stay inside their module's region, depth 27 (three crossings).
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_region"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/run" sched_region.sby > "$build/sby.log" 2>&1 || true
tail -n 3 "$build/sby.log"
grep -q "DONE (PASS" "$build/sby.log"
