#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."
lanes=$1
directory=$2

# Four jobs at most, to leave the machine's other cores free. The set-up
# code runs once, so it is compiled without optimization, and large
# functions and files are split to keep each compile unit small.
jobs=$(( $(nproc) < 4 ? $(nproc) : 4 ))
mkdir -p "$directory"

# A build newer than every source is kept
if [ -x "$directory/tb_top" ] && [ -z "$(find rtl/bceq rtl/shared dv/bceq/tb dv/shared/tb dv/bceq/bind dv/bceq/verilator -newer "$directory/tb_top" -print -quit)" ]; then
  echo "$directory/tb_top is up to date"
  exit 0
fi
exec nice -n 5 verilator --binary --timing --assert --coverage-line --coverage-user \
  -j "$jobs" -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" \
  --output-split 5000 --output-split-cfuncs 500 \
  -Wno-fatal -Wno-lint -Wno-style \
  -f dv/bceq/verilator/verilator.f dv/bceq/verilator/coverage.vlt \
  --top-module tb_top "-DTB_LANES=$lanes" -Mdir "$directory" -o tb_top \
  -f rtl/bceq/bceq.f -f dv/bceq/tb/tb.f
