#!/usr/bin/env bash
# Runs the bcpr_out unit test at LANES 1 and 4 with a few seeds
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build/outregs}/unit_out
mkdir -p "$build"
seeds=${SEEDS:-"1 2 3"}
status=0
for lanes in 1 4; do
  for seed in $seeds; do
    log="$build/lanes${lanes}_seed${seed}.log"
    if tools/sim --seed "$seed" --top tb_bcpr_out -I rtl/shared -I rtl/bcpr -D TB_LANES="$lanes" \
        dv/bcpr/bind/bcpr_out_checker.sv dv/bcpr/bind/bcpr_out_latency_checker.sv dv/shared/bind/bcpr_skid_checker.sv dv/shared/bind/bcpr_fifo_pr_checker.sv \
        rtl/shared/bcpr_ram_sp.v rtl/shared/bcpr_fifo_pr.v rtl/shared/bcpr_skid.v rtl/bcpr/bcpr_out.v \
        dv/bcpr/unit/out/tb_bcpr_out.sv >"$log" 2>&1 && grep -q '^1 passed, 0 failed' "$log"; then
      echo "bcpr_out LANES $lanes seed $seed: pass"
    else
      echo "bcpr_out LANES $lanes seed $seed: FAIL, see $log"
      status=1
    fi
  done
done
exit $status
