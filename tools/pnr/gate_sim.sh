#!/usr/bin/env bash
set -euo pipefail
repo=$1
platform=$2
netlists=$(realpath "$3")
test_name=$4
work=$5

units="bcpr_seg_buf bcpr_int_fft bcpr_fd_mimo bcpr_theta bcpr_pilot bcpr_wiener bcpr_out bcpr_regs"
cd "$repo"
rm -rf "$work"
mkdir -p "$work"
work=$(realpath "$work")

# TEST LINE
line=$(sed 's/#.*//' dv/bcpr/tests/tests.txt | awk -F'|' -v name="$test_name" \
  '{ line = $0; gsub(/ /, "", $1); gsub(/ /, "", $2) } $1 == name && $2 == 1 { print line; exit }')
if [ -z "$line" ]; then
  echo "gate-level test $test_name FAILED: no LANES 1 test of that name in dv/bcpr/tests/tests.txt"
  exit 1
fi
seed=$(echo "$line" | awk -F'|' '{ gsub(/ /, "", $3); print $3 }')
source_words=$(echo "$line" | awk -F'|' '{ print $4 }')
plusargs=$(echo "$line" | awk -F'|' '{ print $5 }')
read -r kind options <<< "$source_words"

# CASE
case_dir=$work/case
trap 'echo "gate-level test $test_name FAILED: the case was not made, see $work/case.log"' ERR
if [ "$kind" = "gen" ]; then
  # shellcheck disable=SC2086
  python3 model/gen.py --seed "$seed" --lanes 1 $options --out "$case_dir" > "$work/case.log" 2>&1
  if [ ! -f "$case_dir/expected.hex" ]; then
    python3 model/bcpr_model.py --case "$case_dir" >> "$work/case.log" 2>&1
  fi
else
  python3 dv/bcpr/scripts/mk_case.py --scenario "dv/bcpr/tests/cases/$options.txt" --seed "$seed" \
    --out "$case_dir" > "$work/case.log" 2>&1
fi
trap - ERR

# NETLIST
# The netlist's top is renamed so that the stand-in can take the name
# bcpr_top, with the parameter and bound checkers of the testbench.
sed 's/^module bcpr_top(/module bcpr_top_netlist(/' "$netlists/bcpr_top/synth/bcpr_top.v" \
  > "$work/bcpr_top_netlist.v"
files=("$work/bcpr_top_netlist.v")
for unit in $units; do
  files+=("$netlists/$unit/synth/$unit.v")
done
cells=()
for kind_file in "$platform"/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v "$platform/verilog/stdcell/empty.v"; do
  cells+=(-v "$kind_file")
done
for model in dv/shared/models/fakeram7_*.v; do
  cells+=(-v "$model")
done

# TESTBENCH
# The unit checkers bind to the units' RTL, which the netlist does not hold,
# so only the top's checker is kept.
grep -v -E '^dv/(bcpr|shared)/bind/' dv/bcpr/tb/tb.f > "$work/tb.f"
sed -i '/^dv\/bcpr\/tb\/tb_top.sv$/i dv/bcpr/bind/bcpr_top_checker.sv' "$work/tb.f"

# SIMULATION
# Every register starts at X, with no random start values.
status=0
# shellcheck disable=SC2086
poppy sim --error-exit 1 -nospecify --seed "$seed" --top tb_top -D TB_LANES=1 +incdir+rtl/shared +incdir+rtl/bcpr \
  "${cells[@]}" "${files[@]}" pnr/gate_sim/bcpr_top_netlist_wrap.v pnr/gate_sim/bcpr_gate_checker.sv \
  -f "$work/tb.f" "+case=$case_dir" $plusargs > "$work/sim.log" 2>&1 || status=$?
summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$work/sim.log" | tail -1 || true)
passed=$(echo "$summary" | awk '{ print $1 }')
failed=$(echo "$summary" | awk '{ print $3 }')
if [ "$status" -ne 0 ] || [ -z "$summary" ] || [ "$failed" != "0" ] || [ "$passed" = "0" ]; then
  echo "gate-level test $test_name FAILED (exit $status, ${summary:-no summary}), see $work/sim.log"
  exit 1
fi
echo "gate-level test $test_name: $summary"
