#!/usr/bin/env bash
# ASAP7 synthesis and OpenSTA setup timing at 320 MHz of the whole wtn_top,
# at full size or at the pnr size (WTN_SIZE=pnr). Units named as arguments are
# synthesized and timed alone at full size instead.
set -u -o pipefail

root=$(pwd)
size=${WTN_SIZE:-full}
work=$(realpath -m "${BUILD_DIR:-build}")/synth
config=$root/syn/config.mk
memory_cap=${SYNTH_MEMORY_CAP:-10737418240}
mkdir -p "$work"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL  synth: FLOW_HOME does not point at the OpenROAD flow scripts"
  exit 1
fi

if [ "$size" = pnr ] || [ $# -eq 0 ]; then
  units=(wtn_top)
else
  units=("$@")
fi

# abc hangs with a long TMPDIR
export TMPDIR=/tmp
summary=$work/$size-summary.txt
printf '%-14s %9s %12s %6s %9s %9s %8s %8s\n' unit cells area_um2 macros worst_ps tns_ps \
  peak_mb minutes >"$summary"
status=0

for unit in "${units[@]}"; do
  name=$size
  [ "$unit" = wtn_top ] || name=${size}_$unit
  variant=(WTN_SIZE="$size")
  [ "$unit" = wtn_top ] || variant+=(WTN_UNIT="$unit")
  flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config"
    WORK_HOME="$work" NUM_CORES="$(nproc)" "${variant[@]}")

  # The machine is shared, so a run starts only with room to spare, and
  # every process of it is capped
  available=$(awk '/MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
  while [ "$available" -lt 12 ]; do
    sleep 30
    available=$(awk '/MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
  done

  /usr/bin/time -v -o "$work/$name-time.txt" prlimit --as="$memory_cap" \
    "${flow[@]}" synth >"$work/$name-flow.log" 2>&1
  rc=$?
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$work/$name-time.txt")
  seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {n = split($2, t, ":"); s = 0;
    for (i = 1; i <= n; i++) s = s * 60 + t[i]; print int(s)}' "$work/$name-time.txt")
  minutes=$(((${seconds:-0} + 30) / 60))
  if [ $rc -ne 0 ]; then
    status=1
    printf '%-14s %9s %12s %6s %9s %9s %8s %8s  FAIL, see %s\n' "$unit" - - - - - \
      "$((${peak:-0} / 1024))" "$minutes" "$work/$name-flow.log" | tee -a "$summary"
    continue
  fi

  results=$("${flow[@]}" print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
  reports=$("${flow[@]}" print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")
  libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
  report=$work/$name-timing.txt

  STA_LIBS=$libs STA_NETLIST=$results/1_2_yosys.v STA_TOP=$unit \
    STA_SDC=$root/syn/constraint.sdc STA_REPORT=$report prlimit --as="$memory_cap" \
    sta -no_init -exit "$root/syn/sta.tcl" >"$work/$name-sta.log" 2>&1 || status=1

  # The last count is the whole hierarchy's
  cells=$(awk '$NF == "cells" {n = $1} END {print n}' "$reports/synth_stat.txt")
  area=$(awk '/Chip area for (top )?module/ {a = $NF} END {print a}' "$reports/synth_stat.txt")
  macros=$(awk '/^macros/ {print $2}' "$report")
  worst=$(awk '/^worst slack/ {print $NF}' "$report")
  tns=$(awk '/^tns/ {print $NF}' "$report")
  printf '%-14s %9s %12s %6s %9s %9s %8s %8s\n' "$unit" "$cells" "$area" "$macros" "$worst" \
    "$tns" "$((${peak:-0} / 1024))" "$minutes" | tee -a "$summary"
done

exit $status
