#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build/bceq_eq}/unit
mkdir -p "$build"
seeds=${SEEDS:-"1 2"}
status=0

sources=(
  rtl/shared/bcpr_cmul3.v rtl/bceq/bceq_mimo_csa.v rtl/bceq/bceq_mimo_round.v rtl/bceq/bceq_mimo_fir.v
  rtl/bceq/bceq_mimo.v rtl/bceq/bceq_adapt_error.v rtl/bceq/bceq_adapt_tap.v rtl/bceq/bceq_adapt_power.v
  rtl/bceq/bceq_adapt.v dv/bceq/bind/bceq_mimo_checker.sv dv/bceq/bind/bceq_adapt_checker.sv
  dv/bceq/unit/eq/bceq_eq_pair.v dv/bceq/unit/eq/tb_eq.sv
)

# UNIT REFERENCE AGAINST THE BLOCK MODEL
if python3 dv/bceq/unit/eq/cross_check.py --seeds "$seeds" >"$build/cross_check.log" 2>&1; then
  echo "reference against model/bceq_model.py: agree"
else
  echo "reference against model/bceq_model.py: FAIL, see $build/cross_check.log"
  status=1
fi

run_one() {
  local lanes=$1 seed=$2 gaps=$3
  local vectors="$build/vectors_lanes${lanes}_seed${seed}_gaps${gaps}"
  local log="$build/eq_lanes${lanes}_seed${seed}_gaps${gaps}.log"
  python3 dv/bceq/unit/eq/eq_ref.py --lanes "$lanes" --seed "$seed" --gap-seed "$gaps" --out "$vectors" \
    >"$vectors.txt"
  local rc=0
  tools/sim --threads 2 --seed "$seed" --random-init "$seed" --random-part bceq_mimo --random-part bceq_adapt \
    --top tb_eq -I rtl/shared -I rtl/bceq \
    -D TB_LANES="$lanes" "${sources[@]}" +dir="$vectors" >"$log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && grep -q '^1 passed, 0 failed$' "$log"; then
    echo "LANES $lanes seed $seed gaps $gaps: pass ($(grep -Eo '^[0-9]+ beats, [0-9]+ windows' "$log"), $(cat "$vectors.txt"))"
  else
    echo "LANES $lanes seed $seed gaps $gaps: FAIL, see $log"
    return 1
  fi
}

for lanes in 1 4; do
  for seed in $seeds; do
    gaps_a=$seed
    gaps_b=$((seed + 100))
    run_one "$lanes" "$seed" "$gaps_a" &
    first=$!
    run_one "$lanes" "$seed" "$gaps_b" &
    second=$!
    wait "$first" || status=1
    wait "$second" || status=1
    # the same segments with other gaps give the same symbols, taps and events
    a="$build/vectors_lanes${lanes}_seed${seed}_gaps${gaps_a}"
    b="$build/vectors_lanes${lanes}_seed${seed}_gaps${gaps_b}"
    if cmp -s "$a/stim.txt" "$b/stim.txt"; then
      echo "LANES $lanes seed $seed: FAIL, gaps $gaps_a and $gaps_b give the same stimulus"
      status=1
    elif [ -s "$a/dump.txt" ] && cmp -s <(sort -s -k1,1 "$a/dump.txt") <(sort -s -k1,1 "$b/dump.txt"); then
      echo "LANES $lanes seed $seed: gaps $gaps_a and $gaps_b give identical symbols, taps and events"
    else
      echo "LANES $lanes seed $seed: FAIL, gaps $gaps_a and $gaps_b differ, see $a/dump.txt and $b/dump.txt"
      status=1
    fi
  done
done
exit $status
