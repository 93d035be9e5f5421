#!/usr/bin/env bash
# Runs the bcpr_wiener unit test against the Python reference at LANES 1 and 4
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build}/stage2/wiener
mkdir -p "$build"
seeds=${SEEDS:-"1 2 3"}
status=0

sources=(
  rtl/shared/bcpr_ram_sp.v rtl/bcpr/bcpr_pilot_delay.v rtl/bcpr/bcpr_rsqrt_rom.v rtl/shared/bcpr_cmul3.v
  rtl/bcpr/bcpr_wiener_csa.v rtl/bcpr/bcpr_wiener_add.v rtl/bcpr/bcpr_wiener_mac.v rtl/bcpr/bcpr_wiener_norm.v
  rtl/bcpr/bcpr_wiener_rotate.v rtl/bcpr/bcpr_wiener_dtable.v rtl/bcpr/bcpr_wiener_dtable_ram.v rtl/bcpr/bcpr_wiener.v
)

for lanes in 1 4; do
  for seed in $seeds; do
    vectors="$build/vectors_lanes${lanes}_seed${seed}"
    log="$build/wiener_lanes${lanes}_seed${seed}.log"
    python3 dv/bcpr/unit/wiener/wiener_ref.py --lanes "$lanes" --seed "$seed" --segments 60 \
      --out "$vectors" >/dev/null
    python3 dv/bcpr/unit/wiener/wiener_ref.py --seed "$seed" --norm-vectors "$vectors/norm.txt" >/dev/null
    rc=0
    # the sweep fails here when some one-LSB table error would change no vector's u
    if ! python3 dv/bcpr/unit/wiener/wiener_ref.py --seed "$seed" --sweep-vectors "$vectors/sweep.txt" \
      >"$build/sweep_lanes${lanes}_seed${seed}.log"; then
      echo "bcpr_wiener LANES $lanes seed $seed: FAIL, see $build/sweep_lanes${lanes}_seed${seed}.log"
      status=1
      continue
    fi
    tools/sim --seed "$seed" --random-init "$seed" --random-part bcpr_wiener --top tb_wiener -I rtl/shared -I rtl/bcpr -D TB_LANES="$lanes" "${sources[@]}" \
      dv/bcpr/bind/bcpr_wiener_checker.sv dv/bcpr/unit/wiener/tb_wiener.sv +dir="$vectors" \
      +norm_vectors="$vectors/norm.txt" +sweep_vectors="$vectors/sweep.txt" >"$log" 2>&1 || rc=$?
    if [ "$rc" -eq 0 ] && grep -q '^1 passed, 0 failed$' "$log"; then
      echo "bcpr_wiener LANES $lanes seed $seed: pass ($(grep -Eo '^[0-9]+ beats' "$log"))"
    else
      echo "bcpr_wiener LANES $lanes seed $seed: FAIL, see $log"
      status=1
    fi
  done
done
exit $status
