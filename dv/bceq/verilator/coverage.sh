#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."

build=$(realpath -m "${BUILD:-build}/bceq_coverage")
# With tests named, the figures are printed but not judged
selection=()
[ $# -gt 0 ] && [ -n "$1" ] && selection=(--test "$1")
# The Verilator builds of the top are kept, the data of earlier runs is not
rm -rf "$build/units" "$build/merged.dat" "$build/merged.info" "$build/annotated" "$build/missed.txt" \
  "$build"/top1/*_l1_* "$build"/top4/*_l4_*
mkdir -p "$build"
for tool in verilator verilator_coverage; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; exit 1; }
done
status=0

# TOP-LEVEL LIST
# The whole list runs, each part at its own LANES with its own build and case
# folders, beside the unit testbenches.
runners=()
for lanes in 1 4; do
  python3 dv/bceq/scripts/run_tests.py --verilator --lanes "$lanes" --build "$build/top$lanes" \
    ${JOBS:+--jobs "$JOBS"} "${selection[@]}" >"$build/top$lanes.log" 2>&1 &
  runners+=($!)
done

# UNIT TESTBENCHES
# They run from a copy of the tree whose simulator front end is Verilator,
# the DSP chain at both LANES side by side and the equalizer pair beside them.
# The DSP chain runs on the flop build only, because its macro build would
# add about five minutes on the critical path and it only swaps the RAMs for
# the macro models. The register and framing testbenches are left out because
# they fail under Verilator 5.052 (the register bench times out in its access
# error test, the framing bench sees no admission gap back to back). All of
# them still run in the simulator under make test.
if [ ${#selection[@]} -eq 0 ]; then
  tree=$build/units/tree
  mkdir -p "$tree"
  cp -r rtl dv model tools "$tree/"
  printf '#!/usr/bin/env bash\nexec "%s/dv/shared/verilator/vsim" "$@"\n' "$tree" >"$tree/tools/sim"
  export VSIM_BUILD=$build/units/verilator VSIM_COVERAGE=$build/units/data
  export VSIM_CONFIG=$tree/dv/bceq/verilator/coverage.vlt
  chains=()
  for lanes in 1 4; do
    (cd "$tree" && python3 dv/bceq/unit/dsp/run_dsp.py --work "$build/units/dsp_l$lanes" --lanes "$lanes") \
      >"$build/units/dsp_l$lanes.log" 2>&1 &
    chains+=($!)
  done
  echo "unit testbenches under Verilator:"
  (cd "$tree" && BUILD=build bash dv/bceq/scripts/run_units.sh eq) || status=1
  for index in 0 1; do
    lanes=$(( index ? 4 : 1 ))
    log=$build/units/dsp_l$lanes.log
    if wait "${chains[$index]}" && grep -Eq '^[1-9][0-9]* passed, 0 failed$' "$log"; then
      echo "PASS unit dsp at LANES $lanes ($(grep -Eo '^[0-9]+ passed' "$log"))"
    else
      echo "FAIL unit dsp at LANES $lanes, see $log"
      status=1
    fi
  done
fi

for index in 0 1; do
  lanes=$(( index ? 4 : 1 ))
  echo "top-level list under Verilator at LANES $lanes:"
  wait "${runners[$index]}" || status=1
  cat "$build/top$lanes.log"
done

# MERGE AND JUDGE
# A failing test, a listed known issue included, adds nothing to the figures
for lanes in 1 4; do
  sed -nE 's/^(KNOWN )?FAIL ([^ ]+) lanes ([0-9]+) seed ([0-9]+):.*/\2_l\3_\4/p' "$build/top$lanes.log" |
    while read -r label; do rm -f "$build/top$lanes/$label/coverage.dat"; done
done
mapfile -t data < <(find "$build/top1" "$build/top4" "$build/units/data" -name '*.dat' 2>/dev/null | sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data written"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" || exit 1
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >/dev/null || exit 1
report=(python3 dv/bceq/verilator/coverage_report.py "$build/merged.dat" --runs "$build/top1" "$build/top4"
  --missed "$build/missed.txt")
if [ ${#selection[@]} -eq 0 ]; then
  "${report[@]}" || status=1
else
  "${report[@]}" || true
fi
echo "coverage written to $build/merged.info and $build/annotated"
echo "coverage run took $SECONDS s"
exit $status
