#!/usr/bin/env bash
# Runs the bcpr_regs unit test at LANES 1 and 4 with a few seeds
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build/outregs}/unit_regs
mkdir -p "$build"
seeds=${SEEDS:-"1 2"}
status=0
for lanes in 1 4; do
  for seed in $seeds; do
    log="$build/lanes${lanes}_seed${seed}.log"
    if tools/sim --seed "$seed" --top tb_bcpr_regs -I rtl/shared -I rtl/bcpr -D TB_LANES="$lanes" \
        dv/bcpr/bind/bcpr_regs_checker.sv dv/bcpr/bind/bcpr_apb_checker.sv \
        rtl/shared/bcpr_ram_sp.v rtl/bcpr/bcpr_capture.v rtl/bcpr/bcpr_regs.v \
        dv/bcpr/unit/regs/tb_bcpr_regs.sv >"$log" 2>&1 && grep -q '^10 passed, 0 failed' "$log"; then
      echo "bcpr_regs LANES $lanes seed $seed: pass"
    else
      echo "bcpr_regs LANES $lanes seed $seed: FAIL, see $log"
      status=1
    fi
  done
done
exit $status
