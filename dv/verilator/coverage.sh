#!/usr/bin/env bash
# Line, branch and cover-point coverage: runs tests under Verilator and merges the results
set -euo pipefail
cd "$(dirname "$0")/../.."

build=build/coverage
selection=()
[ $# -gt 0 ] && [ -n "$1" ] && selection=(--test "$1")
mkdir -p "$build"

status=0
python3 dv/scripts/run_tests.py --verilator --build "$build" --jobs "${JOBS:-$(nproc)}" "${selection[@]}" || status=1

shopt -s nullglob
data=("$build"/*/coverage.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data written"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${data[@]}"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" | tail -3
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat"

# COVER POINTS OF THE CHECKER
python3 - "$build/merged.dat" <<'PY'
import re
import sys

counts = {}
with open(sys.argv[1], encoding="latin-1") as handle:
    for line in handle:
        match = re.search(r"\x01t\x02user\x01.*\x01o\x02(\w+).*' (\d+)$", line)
        if match:
            counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
for name in sorted(counts):
    print(f"{'hit ' if counts[name] else 'MISS'} {name} {counts[name]}")
PY
echo "coverage written to $build/merged.info and $build/annotated"
exit $status
