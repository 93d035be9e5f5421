#!/usr/bin/env bash
set -euo pipefail
repo=$1
platform=$2
unit=$3
synth_dir=$4
netlist=$5
work=$6

lib_dir=$platform/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
)
for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256; do
  libs+=("$lib_dir/$macro.lib")
done

# The checker refuses inputs in its own folder and paths through links, so
# the inputs are copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# REFERENCE
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
(cd "$repo" && gatesyn ref --top "$unit" "${lib_args[@]}" -I rtl/shared -I rtl/bcpr -D BCPR_MACROS=1 -G LANES=1 \
  -f rtl/bcpr/bcpr.f -o "$work/in/ref.v" --findings "$work/in/ref.findings") > "$work/ref.log" 2>&1

# JOB
# A register copy that synthesis made can power up unlike its original, a
# state that the RTL has no match for. A unit with copies is therefore
# proved from one reset cycle, which the interface allows, and the others
# from any power-up state.
from_reset=0
if grep -q $'\tmade\t' "$work/in/stages/ladder.txt"; then
  from_reset=1
fi
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files:"
  for lib in "${libs[@]}"; do
    echo "  - '$lib'"
  done
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  if [ "$from_reset" = 1 ]; then
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: 1"
  fi
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQ_BUDGET_S:-3600}"
  if [ -n "${EQ_MEM_GB:-}" ]; then
    echo "budget_rss_gb: $EQ_MEM_GB"
  fi
  if [ -n "${EQ_THREADS:-}" ]; then
    echo "threads: $EQ_THREADS"
  fi
  echo "report_json: 'report.json'"
} > "$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
grep "Verdict:" eqcheck.log | sed 's/^.*Verdict: /equivalence of '"$unit"': /' || true
if [ "$status" -ne 0 ]; then
  echo "equivalence of $unit FAILED (exit $status), see $work/eqcheck.log"
fi
exit "$status"
