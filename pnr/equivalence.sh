#!/usr/bin/env bash
set -uo pipefail
repo=$(realpath "$1")
platform=$2
unit=$3
netlist=$(realpath "$4")
work=$5
reference=${6:-}
budget=${EQ_BUDGET_S:-3600}

rm -rf "$work"
mkdir -p "$work"
work=$(realpath "$work")
here=$(dirname "$(realpath "$0")")
start=$(date +%s)

export EQ_REPO=$repo
export EQ_UNIT=$unit
export EQ_WORK=$work
export EQ_NETLIST=$netlist
export EQ_PARAMS="LANES=1"
export EQ_LIB_DIR=$platform/lib/NLDM
export EQ_MACROS="fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256"
EQ_LIBS=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  EQ_LIBS="$EQ_LIBS $EQ_LIB_DIR/asap7sc7p5t_$group"
done
export EQ_LIBS

fail() {
  echo "equivalence of $unit FAILED ($1), see $work"
  exit 1
}

# Each step gets what is left of the budget.
run_step() {
  local name=$1
  shift
  local left=$((budget - ($(date +%s) - start)))
  if [ "$left" -le 0 ]; then
    fail "no answer within $budget s"
  fi
  /usr/bin/time -v -o "$work/$name.time" timeout "$left" "$@" > "$work/$name.log" 2>&1
  local status=$?
  if [ "$status" -eq 124 ]; then
    fail "no answer within $budget s, stopped in step $name"
  elif [ "$status" -ne 0 ]; then
    tail -5 "$work/$name.log"
    fail "step $name exited with $status"
  fi
}

# SIDES
# The RTL and the netlist are read apart and written as AIGER files, so
# that no run holds both designs before they are reduced to gates.
if [ -n "$reference" ]; then
  EQ_STEP=netlist EQ_SIDE=gold EQ_NETLIST=$(realpath "$reference") \
    run_step reference yosys -c "$here/equivalence.tcl"
  against="the netlist $reference"
else
  EQ_STEP=rtl run_step reference yosys -c "$here/equivalence.tcl"
  against="the RTL"
fi
EQ_STEP=netlist EQ_SIDE=gate run_step netlist yosys -c "$here/equivalence.tcl"

# PROOF
# ABC pairs the inputs and outputs of the two files by name.
run_step proof yosys-abc -c "read_aiger $work/gold.aig; print_stats; read_aiger $work/gate.aig; print_stats; dsec $work/gold.aig $work/gate.aig"

elapsed=$(($(date +%s) - start))
peak=0
for step in reference netlist proof; do
  kb=$(sed -n 's/^\s*Maximum resident set size (kbytes): //p' "$work/$step.time")
  if [ "$kb" -gt "$peak" ]; then
    peak=$kb
  fi
done
{
  echo "wall_clock_s $elapsed"
  echo "peak_memory_kb $peak"
} > "$work/resources.txt"

grep -E "i/o =|Networks are|asserted in frame" "$work/proof.log" | sed 's/\x1b\[[0-9;]*m//g'
if grep -q "^Networks are equivalent\." "$work/proof.log"; then
  echo "equivalence of $unit with $against: equal in every cycle from the all-zero start, for every input sequence, rst_n included, with the macros cut at their pins ($elapsed s, peak $((peak / 1024)) MB)"
  exit 0
fi
if grep -q "Networks are NOT EQUIVALENT\|Networks are not equivalent" "$work/proof.log"; then
  fail "not equal"
fi
fail "no verdict"
