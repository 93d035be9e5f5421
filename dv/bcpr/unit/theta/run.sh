#!/usr/bin/env bash
# Runs the bcpr_theta unit tests: sine/cosine and rotation, then the unit at LANES 1 and 4
set -euo pipefail
cd "$(dirname "$0")/../../../.."
build=${BUILD:-build}/theta
mkdir -p "$build"
seeds=${SEEDS:-"1 2"}
status=0

ifft_sources=(
  rtl/shared/bcpr_ram_sp.v rtl/shared/bcpr_fifo_pr.v rtl/shared/bcpr_twiddle_rom.v rtl/shared/bcpr_cmul3.v
  rtl/shared/bcpr_fft_round.v rtl/shared/bcpr_fft_delay.v rtl/shared/bcpr_fft_dit_ctrl.v
  rtl/shared/bcpr_fft_dit_lanes.v rtl/shared/bcpr_fft_dit_stage.v rtl/shared/bcpr_fft_dit_rotate.v
  rtl/shared/bcpr_fft_rotate.v
  rtl/shared/bcpr_fft_inv_twiddle.v rtl/shared/bcpr_fft_inv.v
)
theta_sources=(
  rtl/bcpr/bcpr_sine_rom.v rtl/bcpr/bcpr_theta_sincos.v rtl/bcpr/bcpr_theta_rot.v
  rtl/bcpr/bcpr_theta_fifo.v rtl/bcpr/bcpr_theta_ctrl.v rtl/bcpr/bcpr_theta.v
)

report() {
  local name=$1 log=$2 rc=$3
  if [ "$rc" -eq 0 ] && grep -Eq ': [1-9][0-9]* passed, 0 failed$' "$log"; then
    echo "$name: pass ($(grep -Eo '[0-9]+ passed' "$log"))"
  else
    echo "$name: FAIL, see $log"
    status=1
  fi
}

# SINE, COSINE AND ROTATION
for seed in $seeds; do
  vectors="$build/rot_seed${seed}.txt"
  log="$build/rot_seed${seed}.log"
  python3 dv/bcpr/unit/theta/gen_rot_vectors.py --seed "$seed" --out "$vectors" >/dev/null
  rc=0
  tools/sim --top tb_theta_rot -I rtl/shared -I rtl/bcpr rtl/bcpr/bcpr_sine_rom.v rtl/bcpr/bcpr_theta_sincos.v \
    rtl/bcpr/bcpr_theta_rot.v dv/bcpr/unit/theta/tb_theta_rot.sv +vectors="$vectors" >"$log" 2>&1 || rc=$?
  report "sincos and rotation seed $seed" "$log" "$rc"
done

# UNIT
for lanes in 1 4; do
  segments=$([ "$lanes" -eq 1 ] && echo 8 || echo 14)
  for seed in $seeds; do
    vectors="$build/vectors_lanes${lanes}_seed${seed}"
    log="$build/theta_lanes${lanes}_seed${seed}.log"
    python3 dv/bcpr/unit/theta/gen_theta_vectors.py --lanes "$lanes" --segments "$segments" \
      --seed "$seed" --out "$vectors" >/dev/null
    # Even seeds drain the output slowly, so the theta FIFO fills.
    slow=$([ $((seed % 2)) -eq 0 ] && echo +slow_credits || true)
    rc=0
    tools/sim --seed "$seed" --random-init "$seed" --random-part bcpr_theta --top tb_theta -I rtl/shared -I rtl/bcpr \
      -D TB_LANES="$lanes" -D TB_SEGMENTS="$segments" \
      "${ifft_sources[@]}" "${theta_sources[@]}" \
      dv/bcpr/bind/bcpr_theta_checker.sv dv/shared/bind/bcpr_fifo_pr_checker.sv \
      dv/shared/bind/bcpr_fft_checker.sv dv/shared/bind/bcpr_fft_inv_checker.sv \
      dv/bcpr/unit/theta/tb_theta.sv +vectors="$vectors" $slow >"$log" 2>&1 || rc=$?
    report "bcpr_theta LANES $lanes seed $seed" "$log" "$rc"
  done
done

exit $status
