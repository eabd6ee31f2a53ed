#!/usr/bin/env bash
set -euo pipefail
here="$(dirname "$0")"
exec "$here/../run_sby.sh" "$here/evb_stream.sby" prove cover
