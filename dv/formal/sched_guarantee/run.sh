#!/usr/bin/env bash
set -euo pipefail
here="$(dirname "$0")"
exec "$here/../run_sby.sh" "$here/sched_guarantee.sby" prove cover
