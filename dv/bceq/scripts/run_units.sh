#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."
export BUILD=${BUILD:-build}
units=$BUILD/bceq_units
mkdir -p "$units"

declare -a names=(model frame regs dsp eq)
declare -A commands=(
  [model]="python3 model/test_bceq_model.py"
  [frame]="bash dv/bceq/unit/ctrl/run_frame.sh"
  [regs]="bash dv/bceq/unit/ctrl/run_regs.sh"
  [dsp]="bash dv/bceq/unit/dsp/run.sh"
  [eq]="bash dv/bceq/unit/eq/run.sh"
)

selected=("$@")
[ ${#selected[@]} -eq 0 ] && selected=("${names[@]}")

# UNIT_JOBS unit scripts at a time, three unless given. The equalizer script
# runs two simulations at a time and the others one.
limit=${UNIT_JOBS:-3}
passed=0
failed=0
running=()
finish() {
  if wait "$1"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}
for name in "${selected[@]}"; do
  if [ -z "${commands[$name]:-}" ]; then
    echo "FAIL unit $name: no such unit"
    failed=$((failed + 1))
    continue
  fi
  ( start=$(date +%s)
    if BUILD=$units ${commands[$name]} > "$units/$name.log" 2>&1; then
      echo "PASS unit $name ($(( $(date +%s) - start )) s)"
    else
      echo "FAIL unit $name, see $units/$name.log"
      exit 1
    fi ) &
  running+=($!)
  if [ ${#running[@]} -ge "$limit" ]; then
    finish "${running[0]}"
    running=("${running[@]:1}")
  fi
done
for pid in "${running[@]}"; do finish "$pid"; done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
