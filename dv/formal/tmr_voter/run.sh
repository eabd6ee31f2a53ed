#!/usr/bin/env bash
# Proves the voter and the triplicated register with SymbiYosys (k-induction, depth 4).
set -euo pipefail

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
BUILD="${BUILD:-${TMPDIR:-/tmp}/vae_formal_tmr_voter}"

mkdir -p "${BUILD}"
cd "${HERE}"
TMPDIR=/tmp sby -f "${HERE}/tmr_voter.sby" -d "${BUILD}/tmr_voter" > "${BUILD}/sby.log" 2>&1 || true
tail -n 5 "${BUILD}/sby.log"
status="$(cut -d' ' -f1 "${BUILD}/tmr_voter/status" 2>/dev/null || true)"
if [ "${status}" != "PASS" ]; then
  echo "FAIL: tmr_voter proof ended with '${status:-no status}'"
  exit 1
fi
echo "PASS: tmr_voter"
