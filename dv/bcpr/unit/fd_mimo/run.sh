#!/usr/bin/env bash
# Runs the bcpr_fd_mimo unit test at LANES 1 and 4 against the Python reference
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build}/mimo
mkdir -p "$build"
seeds=${SEEDS:-"1 2"}
status=0

sources=(
  rtl/shared/bcpr_ram_sp.v rtl/shared/bcpr_fifo_pr.v rtl/shared/bcpr_twiddle_rom.v
  rtl/bcpr/bcpr_fd_csa.v rtl/bcpr/bcpr_fd_round.v rtl/bcpr/bcpr_fd_pair.v rtl/bcpr/bcpr_fd_ctable.v rtl/bcpr/bcpr_fd_unpack.v
  rtl/bcpr/bcpr_fd_mac.v rtl/bcpr/bcpr_fd_shift.v rtl/bcpr/bcpr_fd_repack.v rtl/bcpr/bcpr_fd_spec.v
  rtl/bcpr/bcpr_fd_mimo.v
  dv/shared/bind/bcpr_fifo_pr_checker.sv dv/bcpr/bind/bcpr_fd_mimo_checker.sv
  dv/bcpr/unit/fd_mimo/tb_fd_mimo.sv
)

report() {
  local name=$1 log=$2 rc=$3
  if [ "$rc" -eq 0 ] && grep -Eq ': [1-9][0-9]* passed, 0 failed$' "$log"; then
    echo "$name: pass ($(grep -Eo '[0-9]+ passed' "$log")), $(grep -Eo 'peak [0-9]+ of [0-9]+' "$log")"
  else
    echo "$name: FAIL, see $log"
    status=1
  fi
}

# Args: name, LANES, seed, then extra simulator options
run() {
  local name=$1 lanes=$2 seed=$3
  shift 3
  local vectors="$build/vectors_l${lanes}_s${seed}"
  local log="$build/${name// /_}.log"
  python3 dv/bcpr/unit/fd_mimo/fd_mimo_model.py --lanes "$lanes" --seed "$seed" --out "$vectors"
  local rc=0
  tools/sim --seed "$seed" --top tb_fd_mimo -I rtl/shared -I rtl/bcpr -I "$vectors" -D TB_LANES="$lanes" \
    +vectors="$vectors" "$@" "${sources[@]}" >"$log" 2>&1 || rc=$?
  report "$name" "$log" "$rc"
}

for seed in $seeds; do
  for lanes in 1 4; do
    run "fd_mimo LANES $lanes seed $seed" "$lanes" "$seed"
  done
done

# PDK macro models and a random register start
for lanes in 1 4; do
  run "fd_mimo LANES $lanes macros" "$lanes" 3 -D BCPR_MACROS dv/shared/models/fakeram7_*.v
  run "fd_mimo LANES $lanes random start" "$lanes" 4 --random-init 4 --random-part bcpr_fd_mimo
done

worst=$(grep -ho "spec_done [0-9]* cycles" "$build/fd_mimo_LANES_4_seed_1.log" | awk '{print $2}' | sort -n | tail -n 1)
echo "LANES 4: at most $worst cycles from bin_last to spec_done"
exit $status
