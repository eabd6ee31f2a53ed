#!/usr/bin/env bash
# Proves that bank swaps and settings switches happen only at crossing boundaries or while the timer
# is stopped (k-induction, depth 8).
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-$(dirname "$0")/../../../build/formal}/bank_swap"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/run" bank_swap.sby > "$build/sby.log" 2>&1 || true
tail -n 3 "$build/sby.log"
grep -q "DONE (PASS" "$build/sby.log"
