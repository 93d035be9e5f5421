#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."
export BUILD=${BUILD:-build}
mkdir -p "$BUILD/units"
# UNIT_JOBS caps the units that run at a time, and by default all run at once
limit=${UNIT_JOBS:-0}

declare -a names=(model fifo seg_buf fft fft_inv int_fft fd_mimo theta pilot wiener out regs)
declare -A commands=(
  [model]="python3 model/test_model.py"
  [fifo]="bash dv/shared/unit/fifo/run.sh"
  [seg_buf]="bash dv/bcpr/unit/seg_buf/run.sh"
  [fft]="python3 dv/shared/unit/fft/run_fft.py"
  [fft_inv]="python3 dv/shared/unit/fft/run_fft_inv.py"
  [int_fft]="python3 dv/bcpr/unit/int_fft/run_int_fft.py"
  [fd_mimo]="bash dv/bcpr/unit/fd_mimo/run.sh"
  [theta]="bash dv/bcpr/unit/theta/run.sh"
  [pilot]="bash dv/bcpr/unit/pilot/run.sh"
  [wiener]="bash dv/bcpr/unit/wiener/run.sh"
  [out]="bash dv/bcpr/unit/out/run.sh"
  [regs]="bash dv/bcpr/unit/regs/run.sh"
  # LANES 4 cases alone, for the coverage run
  [fft_lanes4]="python3 dv/shared/unit/fft/run_fft.py --lanes 4"
)

selected=("$@")
[ ${#selected[@]} -eq 0 ] && selected=("${names[@]}")

passed=0
failed=0
pids=()
for name in "${selected[@]}"; do
  while [ "$limit" -gt 0 ] && [ "$(jobs -rp | wc -l)" -ge "$limit" ]; do
    sleep 1
  done
  ( start=$(date +%s)
    if ${commands[$name]} > "$BUILD/units/$name.log" 2>&1; then
      echo "PASS unit $name ($(( $(date +%s) - start )) s)"
    else
      echo "FAIL unit $name, see $BUILD/units/$name.log"
      exit 1
    fi ) &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  if wait "$pid"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
