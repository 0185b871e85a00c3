#!/usr/bin/env bash
# Simulation model of an ASAP7 netlist: every standard cell replaced by its
# Liberty function, the fakeram7 macros left as instances
set -u -o pipefail

netlist=$1
model=$2

source scripts/gate_common.sh
gate_libraries "gate model"
if [ ! -f "$netlist" ]; then
  echo "FAIL  gate model: no netlist at $netlist"
  exit 1
fi

# The platform's Verilog cell models keep their flops in UDPs behind
# $setuphold delayed nets, which Verilator does not schedule as a simulator
# with timing checks would. The Liberty functions give plain gates and flops.
mkdir -p "$(dirname "$model")"
gate_yosys "gate model" "${model%.v}.log" "$(gate_read_netlist "$netlist")
hierarchy -check -top wtn_top;
flatten;
opt_clean;
check -assert;
select -assert-none t:*_ASAP7_75t_R;
write_verilog -noattr $model;
stat"
