#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: run_sby.sh FILE.sby [TASK ...]"
  exit 1
fi
sby_file="$1"
shift
name="$(basename "$sby_file" .sby)"
if [ ! -f "$sby_file" ]; then
  echo "FAIL $name: $sby_file not found"
  exit 1
fi
here="$(cd "$(dirname "$0")" && pwd)"
build="${BUILD_DIR:-${TMPDIR:-/tmp}/vae_formal}/$name"
mkdir -p "$build"
build="$(cd "$build" && pwd)"
cd "$(dirname "$sby_file")"

# FOUR-SLOT PACKAGE
if grep -q 'FV_SMALL_PKG' "$name.sby"; then
  export FV_SMALL_PKG="$build/vae_pkg_small.sv"
  "$here/small_pkg.sh" "$FV_SMALL_PKG"
fi

# DEEP RUN
# FORMAL_TASK=deep replaces the task list of a file that has a deep task.
if [ "${FORMAL_TASK:-}" = deep ] && awk '/^\[/ { tasks = $0 == "[tasks]" } tasks && $0 == "deep" { found = 1 } END { exit !found }' "$name.sby"; then
  set -- deep
fi

# TASKS
# A task passes only when sby exits with 0 and writes PASS to its status file. The old folder
# is removed first, because sby can stop before it clears the folder and leave a stale PASS.
[ $# -gt 0 ] || set -- ""
failed=0
for task in "$@"; do
  label="${task:-run}"
  work="$build/$label"
  log="$build/$label.log"
  rm -rf "$work" "$log"
  start=$SECONDS

  code=0
  TMPDIR=/tmp sby -f -d "$work" "$name.sby" ${task:+"$task"} > "$log" 2>&1 || code=$?
  result="$(cut -d ' ' -f 1 "$work/status" 2>/dev/null || true)"

  tail -n 3 "$log"
  if [ "$code" -eq 0 ] && [ "$result" = PASS ]; then
    echo "PASS $name $label ($((SECONDS - start)) s)"
  else
    echo "FAIL $name $label: ${result:-no status}, sby exit $code ($((SECONDS - start)) s, log $log)"
    failed=1
  fi
done
exit $failed
