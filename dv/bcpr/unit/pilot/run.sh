#!/usr/bin/env bash
# Runs the bcpr_pilot unit test against the Python reference at LANES 1 and 4
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build}/stage2/pilot
mkdir -p "$build"
seeds=${SEEDS:-"1 2 3"}
status=0

sources=(rtl/shared/bcpr_ram_sp.v rtl/bcpr/bcpr_pilot_delay.v rtl/bcpr/bcpr_pilot_table.v rtl/bcpr/bcpr_pilot.v)

# Short windows for many segments, then one run of windows up to 1,548 symbols
runs=()
for seed in $seeds; do runs+=("$seed:240"); done
runs+=("9:1548")

for lanes in 1 4; do
  for run in "${runs[@]}"; do
    seed=${run%%:*}
    longest=${run##*:}
    vectors="$build/vectors_lanes${lanes}_seed${seed}"
    log="$build/pilot_lanes${lanes}_seed${seed}.log"
    python3 dv/bcpr/unit/pilot/pilot_ref.py --lanes "$lanes" --seed "$seed" --segments 30 \
      --longest "$longest" --out "$vectors" >/dev/null
    rc=0
    tools/sim --seed "$seed" --random-init "$seed" --random-part bcpr_pilot --top tb_pilot -I rtl/shared -I rtl/bcpr -D TB_LANES="$lanes" \
      "${sources[@]}" dv/bcpr/bind/bcpr_pilot_checker.sv dv/bcpr/unit/pilot/tb_pilot.sv +dir="$vectors" \
      >"$log" 2>&1 || rc=$?
    if [ "$rc" -eq 0 ] && grep -q '^1 passed, 0 failed$' "$log"; then
      echo "bcpr_pilot LANES $lanes seed $seed W <= $longest: pass ($(grep -Eo '[0-9]+ w beats' "$log"))"
    else
      echo "bcpr_pilot LANES $lanes seed $seed W <= $longest: FAIL, see $log"
      status=1
    fi
  done
done
exit $status
