#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."
lanes=$1
directory=$2

# The job count stays at four whatever the machine has, to leave cores to
# the rest of CI. The set-up code runs once, so it is compiled without
# optimization. Functions are split at 500 statements and files at 5,000
# because the LANES 4 top otherwise holds single functions of several
# megabytes, and its optimized compile had built 2 of its 9 parts after 15
# minutes.
jobs=$(( $(nproc) < 4 ? $(nproc) : 4 ))
mkdir -p "$directory"

# A build newer than every source is kept
if [ -x "$directory/tb_top" ] && [ -z "$(find rtl/bcpr rtl/shared dv/bcpr/tb dv/shared/tb dv/bcpr/bind dv/shared/bind dv/bcpr/verilator -newer "$directory/tb_top" -print -quit)" ]; then
  echo "$directory/tb_top is up to date"
  exit 0
fi
exec nice -n 5 verilator --binary --timing --assert --coverage-line --coverage-user \
  -j "$jobs" -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" \
  --output-split 5000 --output-split-cfuncs 500 \
  -Wno-fatal -Wno-lint -Wno-style \
  -f dv/bcpr/verilator/verilator.f dv/bcpr/verilator/coverage.vlt \
  --top-module tb_top "-DTB_LANES=$lanes" -Mdir "$directory" -o tb_top \
  -f rtl/bcpr/bcpr.f -f dv/bcpr/tb/tb.f
