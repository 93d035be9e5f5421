#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."

build=$(realpath -m "${BUILD:-build}/coverage")
# With tests named, the figures are printed but not judged
selection=()
[ $# -gt 0 ] && [ -n "$1" ] && selection=(--test "$1")
# The Verilator builds are kept, the data of earlier runs is not
rm -rf "$build/units" "$build/merged.dat" "$build/merged.info" "$build/annotated" \
  "$build"/top/chain* "$build"/top4/chain*
mkdir -p "$build"
for tool in verilator verilator_coverage; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; exit 1; }
done
status=0

# TOP-LEVEL LIST
# Every test of the list runs at LANES 1, and the tests listed at LANES 4 run
# at LANES 4 as well, but for those that coverage_skip.txt names as
# lanes4:NAME. With tests named, those entries do not apply. Each part has
# its own build and case directories. Both run beside the unit testbenches,
# so that the whole run lasts about as long as the LANES 4 build and its
# tests. The LANES 4 tests run as one simulation, because every further
# simulation loads the tables again for about 180,000 cycles.
lanes4_tests=()
while read -r name; do
  if [ ${#selection[@]} -eq 0 ] || [[ ",$1," == *",$name,"* ]]; then
    lanes4_tests+=("$name")
  fi
done < <(awk -F'|' '
  { sub(/#.*/, "") }
  NF >= 6 {
    for (i = 1; i <= NF; i++) gsub(/^[ \t]+|[ \t]+$/, "", $i)
    if ($2 == 4 && $7 == "") print $1
  }' dv/bcpr/tests/tests.txt | sort -u)
lanes4_skip=dv/bcpr/verilator/coverage_skip.txt
if [ ${#selection[@]} -eq 0 ]; then
  lanes4_skip=$build/skip_lanes4.txt
  sed 's/^lanes4://' dv/bcpr/verilator/coverage_skip.txt >"$lanes4_skip"
fi

python3 dv/bcpr/scripts/run_tests.py --verilator --lanes 1 --build "$build/top" ${JOBS:+--jobs "$JOBS"} \
  --skip dv/bcpr/verilator/coverage_skip.txt \
  "${selection[@]}" >"$build/top.log" 2>&1 &
lanes1_pid=$!
lanes4_pid=
if [ ${#lanes4_tests[@]} -gt 0 ]; then
  python3 dv/bcpr/scripts/run_tests.py --verilator --lanes 4 --build "$build/top4" --jobs 1 \
    --skip "$lanes4_skip" --test "$(IFS=,; echo "${lanes4_tests[*]}")" >"$build/top4.log" 2>&1 &
  lanes4_pid=$!
fi

# UNIT TESTBENCHES
# They run from a copy of the tree whose simulator front end is Verilator.
if [ ${#selection[@]} -eq 0 ]; then
  tree=$build/units/tree
  mkdir -p "$tree"
  cp -r rtl dv model tools "$tree/"
  printf '#!/usr/bin/env bash\nexec "%s/dv/shared/verilator/vsim" "$@"\n' "$tree" >"$tree/tools/sim"
  export VSIM_BUILD=$build/units/verilator VSIM_COVERAGE=$build/units/data
  export VSIM_CONFIG=$tree/dv/bcpr/verilator/coverage.vlt
  read -r -a units <<<"${COVERAGE_UNITS-theta fft_lanes4}"
  if [ ${#units[@]} -gt 0 ]; then
    # The units run side by side, each with its log in $tree/build/units
    echo "unit testbenches under Verilator:"
    (cd "$tree" && BUILD=build bash dv/bcpr/scripts/run_units.sh "${units[@]}") || status=1
  fi
fi

echo "top-level list under Verilator at LANES 1:"
wait "$lanes1_pid" || status=1
cat "$build/top.log"
if [ -n "$lanes4_pid" ]; then
  echo "tests listed at LANES 4, under Verilator at LANES 4:"
  wait "$lanes4_pid" || status=1
  cat "$build/top4.log"
fi

# MERGE AND JUDGE
mapfile -t data < <(find "$build/top" "$build/top4" "$build/units/data" -name '*.dat' 2>/dev/null | sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data written"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" || exit 1
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >/dev/null || exit 1
if [ ${#selection[@]} -eq 0 ]; then
  python3 dv/bcpr/verilator/coverage_report.py "$build/merged.dat" --missed "$build/missed.txt" || status=1
else
  python3 dv/bcpr/verilator/coverage_report.py "$build/merged.dat" --missed "$build/missed.txt" || true
fi
echo "coverage written to $build/merged.info and $build/annotated"
exit $status
