#!/usr/bin/env bash
# ASAP7 synthesis of the full-size wtn_top, then setup timing with OpenSTA
set -eu -o pipefail

root=$(pwd)
work=$root/build/synth
config=$root/syn/config.mk
mkdir -p "$work"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL  synth: FLOW_HOME does not point at the OpenROAD flow scripts"
  exit 1
fi

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config"
  WORK_HOME="$work" WTN_SIZE=full NUM_CORES="$(nproc)")

# abc hangs with a long TMPDIR
export TMPDIR=/tmp
"${flow[@]}" synth 2>&1 | tee "$work/flow.log"

results=$("${flow[@]}" print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
netlist=$results/1_synth.v
[ -f "$netlist" ] || netlist=$results/1_2_yosys.v

STA_LIBS=$libs STA_NETLIST=$netlist STA_SDC=$root/syn/constraint.sdc \
  STA_REPORT=$work/report.txt sta -no_init -exit "$root/syn/sta.tcl" 2>&1 | tee "$work/sta.log"

grep -E '^(wns|tns|cells|macros)' "$work/report.txt"
