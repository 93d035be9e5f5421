#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build/bceq_ctrl}/unit_regs
mkdir -p "$build"
seeds=${SEEDS:-"1 2"}
status=0
for lanes in 4 1; do
  for seed in $seeds; do
    log="$build/lanes${lanes}_seed${seed}.log"
    if tools/sim --seed "$seed" --random-init "$seed" --random-part bceq_regs --top tb_bceq_regs \
        -I rtl/bceq -D TB_LANES="$lanes" \
        dv/bceq/bind/bceq_regs_checker.sv rtl/bceq/bceq_regs.v dv/bceq/unit/ctrl/tb_bceq_regs.sv \
        >"$log" 2>&1 && grep -q '^1 passed, 0 failed' "$log"; then
      echo "bceq_regs LANES $lanes seed $seed: pass"
    else
      echo "bceq_regs LANES $lanes seed $seed: FAIL, see $log"
      status=1
    fi
  done
done
exit $status
