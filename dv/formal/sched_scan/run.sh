#!/usr/bin/env bash
# Complete proof that the scan picks the first ready records in queue order with enough words, and that the send list follows the fetched records, with sixteen and with four descriptor slots.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_scan"
mkdir -p "$build"
cd "$here"

export FV_SMALL_PKG="$build/vae_pkg_small.sv"
sed -e 's/DESCRIPTORS = 16;/DESCRIPTORS = 4;/' -e 's/DESC_W = 4;/DESC_W = 2;/' \
  ../../../rtl/common/vae_pkg.sv > "$FV_SMALL_PKG"
if ! grep -q "DESCRIPTORS = 4;" "$FV_SMALL_PKG" || ! grep -q "DESC_W = 2;" "$FV_SMALL_PKG"; then
  echo "vae_pkg.sv no longer holds DESCRIPTORS = 16 and DESC_W = 4, so the small task cannot be built"
  exit 1
fi

status=0
for task in full small; do
  TMPDIR=/tmp sby -f -d "$build/$task" sched_scan.sby "$task" > "$build/$task.log" 2>&1 || true
  tail -n 3 "$build/$task.log"
  grep -q "DONE (PASS" "$build/$task.log" || status=1
done
exit $status
