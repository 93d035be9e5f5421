#!/usr/bin/env bash
# Testbench self-test: the bypass stand-in must pass, and every injected fault must be caught
set -uo pipefail
cd "$(dirname "$0")/../.."

build=build/tb_selftest
mkdir -p "$build"
passed=0
failed=0

for lanes in 4 1; do
  case_dir=$build/case_lanes$lanes
  python3 dv/scripts/mk_case.py --scenario dv/tests/cases/selftest.txt --seed 5 --out "$case_dir" || exit 1
  for fault in 0 1 2 3 4; do
    log=$build/lanes${lanes}_fault$fault.log
    tools/sim --seed 5 --random-init 5 --top tb_top -D TB_LANES=$lanes \
      dv/tb/selftest/bcpr_top_loopback.sv -f dv/tb/tb.f +case="$case_dir" \
      +gap_pct=20 +stall_pct=30 +fault=$fault +timeout_cycles=200000 >"$log" 2>&1
    code=$?
    if { [ $fault -eq 0 ] && [ $code -eq 0 ] && grep -q "^[1-9][0-9]* passed, 0 failed$" "$log"; } ||
        { [ $fault -ne 0 ] && [ $code -ne 0 ]; }; then
      echo "PASS lanes $lanes fault $fault (exit $code)"
      passed=$((passed + 1))
    else
      echo "FAIL lanes $lanes fault $fault (exit $code), see $log"
      failed=$((failed + 1))
    fi
  done
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
