#!/usr/bin/env bash
# wtn_top as the Yosys Verilog frontend reads it for synthesis, flattened and
# written back as Verilog for simulation
set -u -o pipefail

model=$1
shift
params=("$@")

source scripts/gate_common.sh
gate_libraries "gate rtl"

# No optimization, so the model shows only how the frontend read the RTL
mkdir -p "$(dirname "$model")"
gate_yosys "gate rtl" "${model%.v}.log" "$(gate_read_rtl "${params[@]}")
flatten;
opt_clean;
write_verilog -noattr $model"
