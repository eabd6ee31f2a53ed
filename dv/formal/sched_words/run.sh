#!/usr/bin/env bash
# Bounded proof that threshold words are conserved and every drop is counted, depth 36 (four crossings), or 90 (one record lifetime) with FORMAL_TASK=deep.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_words"
task="${FORMAL_TASK:-bmc}"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/$task" sched_words.sby "$task" > "$build/$task.log" 2>&1 || true
tail -n 3 "$build/$task.log"
grep -q "DONE (PASS" "$build/$task.log"
