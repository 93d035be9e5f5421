#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."
block=${1:?usage: lint.sh BLOCK}
list=rtl/$block/$block.f
top=${block}_top

status=0
for tool in verilator slang verible-verilog-format; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; exit 1; }
done
[ -f "$list" ] || { echo "missing file: $list"; exit 1; }
lint_dir=${BUILD:-build}/lint/$block
mkdir -p "$lint_dir"

# Waivers in force: inline lint_off pragmas in the files of the list and the
# entries of the waiver file
waiver_file=dv/$block/verilator/lint_waivers.vlt
[ -f "$waiver_file" ] || { echo "missing file: $waiver_file"; exit 1; }
mapfile -t rtl_files < <(grep -Ev '^[[:space:]]*(\+|-|#|//|$)' "$list")
for file in "${rtl_files[@]}"; do
  [ -f "$file" ] || { echo "missing file: $file"; exit 1; }
done
inline_waivers=$(cat "${rtl_files[@]}" | grep -o 'lint_off' | wc -l)
file_waivers=$(grep -c '^[[:space:]]*lint_off' "$waiver_file" || true)

for lanes in 4 1; do
  echo "LANES=$lanes waivers in force: $((inline_waivers + file_waivers))" \
    "($inline_waivers inline pragmas in $list, $file_waivers entries in $waiver_file)"
  if verilator --lint-only -Wall -Irtl/shared -Irtl/"$block" --top-module "$top" -GLANES="$lanes" \
      "$waiver_file" -f "$list" >"$lint_dir"/verilator_lanes$lanes.log 2>&1; then
    echo "verilator LANES=$lanes clean"
  else
    cat "$lint_dir"/verilator_lanes$lanes.log
    echo "verilator LANES=$lanes FAILED"
    status=1
  fi

  if slang --top "$top" -G LANES="$lanes" -f "$list" >"$lint_dir"/slang_lanes$lanes.log 2>&1 &&
      ! grep -q "warning:" "$lint_dir"/slang_lanes$lanes.log; then
    echo "slang LANES=$lanes clean"
  else
    cat "$lint_dir"/slang_lanes$lanes.log
    echo "slang LANES=$lanes FAILED"
    status=1
  fi
done

# MACRO BUILD
# The RAM wrapper's macro branch and the macro models, as synthesis and the
# layout build see them
mapfile -t model_files < <(ls dv/shared/models/fakeram7_*.v 2>/dev/null)
[ ${#model_files[@]} -gt 0 ] || { echo "missing files: dv/shared/models/fakeram7_*.v"; exit 1; }
echo "LANES=1 macro build waivers in force: $((inline_waivers + file_waivers))" \
  "($inline_waivers inline pragmas in $list, $file_waivers entries in $waiver_file)"
# Verilator lints the macro build at LANES 1 only, to keep make lint short,
# because at LANES 4 it adds close to two minutes. Slang takes both.
if verilator --lint-only -Wall -Irtl/shared -Irtl/"$block" --top-module "$top" -GLANES=1 -DBCPR_MACROS \
    "$waiver_file" -f "$list" "${model_files[@]}" \
    >"$lint_dir"/verilator_lanes1_macros.log 2>&1; then
  echo "verilator LANES=1 macro build clean"
else
  cat "$lint_dir"/verilator_lanes1_macros.log
  echo "verilator LANES=1 macro build FAILED"
  status=1
fi

for lanes in 4 1; do
  log="$lint_dir"/slang_lanes${lanes}_macros.log
  if slang --top "$top" -G LANES="$lanes" -D BCPR_MACROS -f "$list" "${model_files[@]}" \
      >"$log" 2>&1 && ! grep -q "warning:" "$log"; then
    echo "slang LANES=$lanes macro build clean"
  else
    cat "$log"
    echo "slang LANES=$lanes macro build FAILED"
    status=1
  fi
done

# FORMAT
unformatted=0
for file in rtl/shared/*.v rtl/"$block"/*.v dv/shared/bind/*.sv dv/"$block"/bind/*.sv; do
  if ! verible-verilog-format --verify "$file" >/dev/null 2>&1; then
    echo "not in Verible format: $file"
    unformatted=$((unformatted + 1))
  fi
done
if [ "$unformatted" -eq 0 ]; then
  echo "verible-verilog-format: rtl/shared, rtl/$block, dv/shared/bind and dv/$block/bind clean"
else
  echo "verible-verilog-format: $unformatted files FAILED"
  status=1
fi
exit $status
