#!/usr/bin/env bash
# Segment buffer unit test at LANES 1 and 4, flip-flop and macro store builds.
set -euo pipefail
cd "$(dirname "$0")/../../../.."
seeds="${SEEDS:-1 2 3}"
configs=(
  "-DTB_LANES=4 -DTB_SEGMENTS=16"
  "-DTB_LANES=4 -DTB_SEGMENTS=12 -DBCPR_MACROS"
  "-DTB_LANES=1 -DTB_SEGMENTS=8"
  "-DTB_LANES=1 -DTB_SEGMENTS=6 -DBCPR_MACROS"
)
passed=0
failed=0
for config in "${configs[@]}"; do
  for seed in $seeds; do
    # The macro build starts from X, so that the models' unknown read data
    # outside a read cycle stays unknown and a stale read fails the test.
    start=(--random-init "$seed" --random-part bcpr_seg_buf)
    [[ "$config" == *BCPR_MACROS* ]] && start=()
    # shellcheck disable=SC2086
    if tools/sim "${start[@]}" --seed "$seed" --top tb_seg_buf -Irtl/shared -Irtl/bcpr $config \
      rtl/shared/bcpr_ram_sp.v rtl/bcpr/bcpr_window_check.v rtl/bcpr/bcpr_seg_store.v rtl/bcpr/bcpr_seg_buf.v \
      dv/shared/models/fakeram7_*.v dv/bcpr/bind/bcpr_seg_buf_checker.sv dv/bcpr/bind/bcpr_seg_buf_latency_checker.sv dv/bcpr/unit/seg_buf/tb_seg_buf.sv; then
      passed=$((passed + 1))
    else
      echo "FAILED: $config seed $seed"
      failed=$((failed + 1))
    fi
  done
done
echo "seg_buf: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
