#!/usr/bin/env bash
# Verilator, slang and Icarus lint of the design at the full and reduced configurations
set -u

top=$1
filelist=$2
shift 2
reduced=("$@")

# Logs and lines of a top other than wtn_top carry its name
tag=""
[ "$top" = wtn_top ] || tag="$top-"

logdir=${BUILD_DIR:-build}/lint
mkdir -p "$logdir"
failures=0

check() {
  local label=$tag$1
  shift
  local log=$logdir/$label.log
  if "$@" >"$log" 2>&1; then
    echo "PASS  lint $label"
  else
    failures=$((failures + 1))
    echo "FAIL  lint $label, see $log"
    { python3 scripts/lint_summary.py "$log" | grep . || tail -n 5 "$log"; } |
      head -n 30 | sed 's/^/      /'
  fi
}

if [ ! -f "$filelist" ]; then
  echo "FAIL  lint: $filelist does not exist"
  exit 1
fi

verilator_params=()
slang_params=()
icarus_params=()
for param in "${reduced[@]}"; do
  verilator_params+=("-G$param")
  slang_params+=(-G "$param")
  icarus_params+=("-P$top.$param")
done

# Verilator, with its Verilog-2005 grammar because the RTL must be Verilog-2005
verilator_2005=(verilator --lint-only -Wall --language 1364-2005 -Irtl lint/verilator.vlt)
check verilator-full \
  "${verilator_2005[@]}" -f "$filelist" --top-module "$top"
check verilator-reduced \
  "${verilator_2005[@]}" -f "$filelist" --top-module "$top" "${verilator_params[@]}"

# slang
check slang-full \
  slang -f lint/slang.f -f "$filelist" --top "$top"
check slang-reduced \
  slang -f lint/slang.f -f "$filelist" --top "$top" "${slang_params[@]}"

# Macro build for ASAP7, against our models of the fakeram7 macros
macro_models=(dv/fakeram/*.v)
if [ ! -f "${macro_models[0]}" ]; then
  failures=$((failures + 1))
  echo "FAIL  lint asap7: no fakeram7 models in dv/fakeram"
else
  library=()
  for model in "${macro_models[@]}"; do
    library+=(-v "$model")
  done
  check verilator-asap7 \
    "${verilator_2005[@]}" -DWTN_ASAP7_MACROS -f "$filelist" "${library[@]}" --top-module "$top"
  check slang-asap7 \
    slang -f lint/slang.f -DWTN_ASAP7_MACROS -f "$filelist" "${library[@]}" --top "$top"
fi

# Icarus as a second Verilog-2005 parser, which refuses declarations in
# unnamed blocks and end labels where Verilator lets them through. It runs at
# the reduced size only, because it takes nearly two minutes to elaborate the
# full one. The macro run parses the ASAP7 branch of the RAM wrapper and the
# models, which this size does not instantiate.
icarus_2005=(iverilog -g2005 -gno-xtypes -t null -Irtl -s "$top")
check icarus-reduced \
  "${icarus_2005[@]}" "${icarus_params[@]}" -f "$filelist"
check icarus-asap7 \
  "${icarus_2005[@]}" "${icarus_params[@]}" -DWTN_ASAP7_MACROS -f "$filelist" "${macro_models[@]}"

[ $failures -eq 0 ]
