#!/usr/bin/env bash
# Complete proof (k-induction) that buffer pointers and writes stay inside their module's region, with four descriptor slots and one or two modules, and a bounded proof with sixteen slots, depth 27 (three crossings), or 90 (one record lifetime) with FORMAL_TASK=deep.
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/sched_region"
mkdir -p "$build"
cd "$here"

# The queue logic takes every descriptor index modulo DESCRIPTORS, so the
# small task reads the same package with four slots.
export FV_SMALL_PKG="$build/vae_pkg_small.sv"
sed -e 's/DESCRIPTORS = 16;/DESCRIPTORS = 4;/' -e 's/DESC_W = 4;/DESC_W = 2;/' \
  ../../../rtl/common/vae_pkg.sv > "$FV_SMALL_PKG"
if ! grep -q "DESCRIPTORS = 4;" "$FV_SMALL_PKG" || ! grep -q "DESC_W = 2;" "$FV_SMALL_PKG"; then
  echo "vae_pkg.sv no longer holds DESCRIPTORS = 16 and DESC_W = 4, so the small task cannot be built"
  exit 1
fi

if [ "${FORMAL_TASK:-}" = deep ]; then tasks="deep"; else tasks="small single bmc"; fi
status=0
for task in $tasks; do
  TMPDIR=/tmp sby -f -d "$build/$task" sched_region.sby "$task" > "$build/$task.log" 2>&1 || true
  tail -n 3 "$build/$task.log"
  grep -q "DONE (PASS" "$build/$task.log" || status=1
done
exit $status
