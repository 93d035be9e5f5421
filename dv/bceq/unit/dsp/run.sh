#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build/bceq_dsp}/unit
mkdir -p "$build"
status=0

for macros in "" --macros; do
  log="$build/dsp${macros:+_macros}.log"
  rc=0
  python3 dv/bceq/unit/dsp/run_dsp.py --work "$build" $macros "$@" >"$log" 2>&1 || rc=$?
  grep -E '^(PASS|FAIL)' "$log" || true
  if [ "$rc" -eq 0 ] && grep -Eq '^[1-9][0-9]* passed, 0 failed$' "$log"; then
    echo "dsp chain${macros:+ with macro RAMs}: pass ($(grep -Eo '^[0-9]+ passed' "$log"))"
  else
    echo "dsp chain${macros:+ with macro RAMs}: FAIL, see $log"
    status=1
  fi
done

exit $status
