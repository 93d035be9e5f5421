#!/usr/bin/env bash
# FIFO test over several widths and depths, flip-flop and macro builds, then the skid test.
set -euo pipefail
cd "$(dirname "$0")/../../../.."
seeds="${SEEDS:-1 2 3}"
configs=(
  "-DTB_WIDTH=24 -DTB_DEPTH=40"
  "-DTB_WIDTH=7 -DTB_DEPTH=3"
  "-DTB_WIDTH=16 -DTB_DEPTH=9"
  "-DTB_WIDTH=40 -DTB_DEPTH=64 -DBCPR_MACROS"
  "-DTB_WIDTH=100 -DTB_DEPTH=387 -DBCPR_MACROS"
  "-DTB_WIDTH=20 -DTB_DEPTH=1200 -DBCPR_MACROS"
)
passed=0
failed=0
for config in "${configs[@]}"; do
  for seed in $seeds; do
    # The macro builds start from X, because only a four-state run carries
    # the models' X on stale read data to the checks.
    start=(--random-init "$seed" --random-part bcpr_fifo_pr)
    [[ $config == *BCPR_MACROS* ]] && start=()
    # shellcheck disable=SC2086
    if tools/sim "${start[@]}" --seed "$seed" --top tb_fifo_pr -Irtl/shared $config \
      rtl/shared/bcpr_ram_sp.v rtl/shared/bcpr_fifo_pr.v dv/shared/models/fakeram7_*.v \
      dv/shared/bind/bcpr_fifo_pr_checker.sv dv/shared/unit/fifo/tb_fifo_pr.sv; then
      passed=$((passed + 1))
    else
      echo "FAILED: $config seed $seed"
      failed=$((failed + 1))
    fi
  done
done
for seed in $seeds; do
  if tools/sim --random-init "$seed" --random-part bcpr_skid --seed "$seed" --top tb_skid -Irtl/shared \
    rtl/shared/bcpr_skid.v dv/shared/bind/bcpr_skid_checker.sv dv/shared/unit/fifo/tb_skid.sv; then
    passed=$((passed + 1))
  else
    echo "FAILED: skid seed $seed"
    failed=$((failed + 1))
  fi
done
echo "fifo: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
