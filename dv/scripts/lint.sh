#!/usr/bin/env bash
# Verilator and slang lint of rtl/bcpr.f at LANES 4 and 1; a missing tool or file fails
set -uo pipefail
cd "$(dirname "$0")/../.."

status=0
for tool in verilator slang; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; exit 1; }
done
[ -f rtl/bcpr.f ] || { echo "missing file: rtl/bcpr.f"; exit 1; }
mkdir -p build/lint

# Waivers in force: inline lint_off pragmas in the files of rtl/bcpr.f and the
# entries of the waiver file
waiver_file=dv/verilator/lint_waivers.vlt
[ -f "$waiver_file" ] || { echo "missing file: $waiver_file"; exit 1; }
mapfile -t rtl_files < <(grep -Ev '^[[:space:]]*(\+|-|#|//|$)' rtl/bcpr.f)
for file in "${rtl_files[@]}"; do
  [ -f "$file" ] || { echo "missing file: $file"; exit 1; }
done
inline_waivers=$(cat "${rtl_files[@]}" | grep -o 'lint_off' | wc -l)
file_waivers=$(grep -c '^[[:space:]]*lint_off' "$waiver_file" || true)

for lanes in 4 1; do
  echo "LANES=$lanes waivers in force: $((inline_waivers + file_waivers))" \
    "($inline_waivers inline pragmas in rtl/bcpr.f, $file_waivers entries in $waiver_file)"
  if verilator --lint-only -Wall -Irtl --top-module bcpr_top -GLANES="$lanes" \
      dv/verilator/lint_waivers.vlt -f rtl/bcpr.f >build/lint/verilator_lanes$lanes.log 2>&1; then
    echo "verilator LANES=$lanes clean"
  else
    cat build/lint/verilator_lanes$lanes.log
    echo "verilator LANES=$lanes FAILED"
    status=1
  fi

  if slang --top bcpr_top -G LANES="$lanes" -f rtl/bcpr.f >build/lint/slang_lanes$lanes.log 2>&1 &&
      ! grep -q "warning:" build/lint/slang_lanes$lanes.log; then
    echo "slang LANES=$lanes clean"
  else
    cat build/lint/slang_lanes$lanes.log
    echo "slang LANES=$lanes FAILED"
    status=1
  fi
done
exit $status
