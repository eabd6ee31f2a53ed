#!/usr/bin/env bash
# Bounded proof that threshold words are conserved and every drop is counted, depth 36 (four crossings).
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_words"
mkdir -p "$build"
cd "$here"
TMPDIR=/tmp sby -f -d "$build/run" sched_words.sby > "$build/sby.log" 2>&1 || true
tail -n 3 "$build/sby.log"
grep -q "DONE (PASS" "$build/sby.log"
