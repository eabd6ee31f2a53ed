#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")"

if [ "${FORMAL_TASK:-}" = deep ]; then
  exec ../run_sby.sh sched_words.sby deep
fi
exec ../run_sby.sh sched_words.sby small bmc
