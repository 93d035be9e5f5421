#!/usr/bin/env bash
# Runs the bcpr_out unit test at LANES 1 and 4 with a few seeds
set -euo pipefail
cd "$(dirname "$0")/../../.."
build=${BUILD:-build/outregs}/unit_out
mkdir -p "$build"
seeds=${SEEDS:-"1 2 3"}
status=0
for lanes in 1 4; do
  for seed in $seeds; do
    log="$build/lanes${lanes}_seed${seed}.log"
    if tools/sim --seed "$seed" --top tb_bcpr_out -I rtl -D TB_LANES="$lanes" \
        dv/bind/bcpr_out_checker.sv dv/bind/bcpr_out_latency_checker.sv dv/bind/bcpr_skid_checker.sv dv/bind/bcpr_fifo_pr_checker.sv \
        rtl/bcpr_ram_sp.v rtl/bcpr_fifo_pr.v rtl/bcpr_skid.v rtl/bcpr_out.v \
        dv/unit/out/tb_bcpr_out.sv >"$log" 2>&1 && grep -q '^1 passed, 0 failed' "$log"; then
      echo "bcpr_out LANES $lanes seed $seed: pass"
    else
      echo "bcpr_out LANES $lanes seed $seed: FAIL, see $log"
      status=1
    fi
  done
done
exit $status
