#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build/bceq_ctrl}/unit_frame
mkdir -p "$build"
seeds=${SEEDS:-"1 2 3"}
status=0
for build_kind in flops macros; do
  for lanes in 4 1; do
    for seed in $seeds; do
      # The macro build starts from X, because only a four-state run carries
      # the models' X on stale read data to the checks.
      extra=(--random-init "$seed" --random-part bceq_in --random-part bceq_out)
      [ "$build_kind" = macros ] && extra=(-D BCPR_MACROS dv/shared/models/fakeram7_*.v)
      log="$build/${build_kind}_lanes${lanes}_seed${seed}.log"
      if tools/sim --seed "$seed" --top tb_bceq_frame -I rtl/shared -I rtl/bceq -D TB_LANES="$lanes" \
          "${extra[@]}" dv/bceq/bind/bceq_in_checker.sv dv/bceq/bind/bceq_out_checker.sv \
          dv/shared/bind/bcpr_fifo_pr_checker.sv dv/shared/bind/bcpr_skid_checker.sv \
          rtl/shared/bcpr_ram_sp.v rtl/shared/bcpr_fifo_pr.v rtl/shared/bcpr_skid.v \
          rtl/bceq/bceq_in.v rtl/bceq/bceq_out.v dv/bceq/unit/ctrl/tb_bceq_frame.sv \
          >"$log" 2>&1 && grep -q '^1 passed, 0 failed' "$log"; then
        echo "bceq framing $build_kind LANES $lanes seed $seed: pass"
      else
        echo "bceq framing $build_kind LANES $lanes seed $seed: FAIL, see $log"
        status=1
      fi
    done
  done
done
exit $status
