#!/usr/bin/env bash
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"

# The queue logic takes every descriptor index modulo DESCRIPTORS, so the
# small tasks read the same package with four slots.
sed -e 's/DESCRIPTORS = 16;/DESCRIPTORS = 4;/' -e 's/DESC_W = 4;/DESC_W = 2;/' \
  "$here/../../rtl/common/vae_pkg.sv" > "$1"
if ! grep -q "DESCRIPTORS = 4;" "$1" || ! grep -q "DESC_W = 2;" "$1"; then
  echo "vae_pkg.sv no longer holds DESCRIPTORS = 16 and DESC_W = 4, so the small task cannot be built"
  exit 1
fi
