#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")"
exec ../run_sby.sh sched_slots.sby
