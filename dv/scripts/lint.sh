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

for lanes in 4 1; do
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
